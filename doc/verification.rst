Verification
============

The receiver is verified at the top level by a class-based, constrained-random
SystemVerilog testbench (``tb_top``) that drives both input streams from a
radio model written in C++ and called through DPI-C. The testbench and the
model are written from the Waveform and Interface sections of this
specification and from the top level's ports, never from the RTL. Expected
output comes from the transmitter's own record of what it sent.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - component
     - file
     - job
   * - radio model
     - ``dv/model/lgn_radio.cc``, ``lgn_waveform.cc``
     - transmitter, channel per antenna, gain stage, ADC, and the record of
       every frame sent
   * - radio driver
     - ``dv/top/lgn_tb_pkg.sv``
     - one sample pair per eight clocks on both input streams, antenna 1
       skewed by 0 to 3 clocks, gain updates passed to the gain stage
   * - APB driver and register access
     - ``dv/top/lgn_tb_pkg.sv``, ``lgn_tb_regs.sv``
     - APB4 accesses with a 64-clock timeout, and every register access of
       the tests by name
   * - output monitor
     - ``dv/top/lgn_tb_pkg.sv``
     - backpressure (random ready duty, random stalls within the absorbed
       figure of the Interface section, forced holds) and capture of
       accepted beats
   * - scoreboard
     - ``dv/top/lgn_tb_pkg.sv``
     - exact beat sequence per frame, hard decisions, MER of QPSK soft bits
   * - protocol assertions and cover points
     - ``dv/top/lgn_tb_if.sv``
     - input, output and APB handshakes, and the cover points below
   * - random scenarios and measurements
     - ``dv/top/lgn_tb_random_pkg.sv``
     - the scenario class of the constrained-random runs and its
       covergroups, the MER meter on the equalizer probe, and ideal
       maximal-ratio combining
   * - tests
     - ``dv/top/tb_top.sv``, ``tb_tests_*.svh``, ``dv/top/tests*.list``
     - the top-level tests and their seeds and parameters

Every run starts with ``rst_n`` high for three clocks with assertions off,
and then holds it low for 20 clocks. From a random start state the
synchronized reset can already be low, and a falling ``rst_n`` would then
give the flops behind it no edge, so they would keep their random values
until the first clock. The three clocks raise the synchronized reset, and the
fall of ``rst_n`` then resets every flop at once, as the level does in
silicon.

``tb_top`` takes the parameters ``NUM_ANT``, ``N_MAX`` and ``IN_W`` and builds
the receiver's configuration from them, so every shipped build runs with
``-G`` overrides. The test is chosen with ``+test=NAME``. Every test has a
cycle watchdog (2,000,000 clocks unless ``+watchdog=N`` is given), ends with
one line ``PASS NAME`` or ``FAIL NAME REASON``, and calls ``$error`` on
failure.

.. list-table:: Plusargs
   :header-rows: 1

   * - plusarg
     - default
     - meaning
   * - ``+test=NAME``
     - e2e_256
     - test to run
   * - ``+log2n=L``
     - 8
     - log2 N of the frames of the e2e and cfo tests
   * - ``+seed=N``
     - drawn from the simulator's seed
     - seed of the radio model
   * - ``+guard=G``, ``+iterations=I``, ``+time_interp=T``
     - 2, 0, 1
     - guard code, re-estimation passes and time interpolation written to
       FRAME
   * - ``+frames=F``, ``+num_data=L``, ``+const=C``
     - 3, random 1 to 8, random
     - frames of the e2e tests, their L and constellation
   * - ``+snr=S``, ``+level=D``
     - 25, random -60 to -40
     - SNR in dB, input level in dBFS at gain code 0
   * - ``+cfo_milli=M``, ``+doppler=H``
     - random within 450, 0
     - CFO in thousandths of a spacing, largest Doppler shift in Hz
   * - ``+fading=F``
     - 0
     - maximum Doppler in Hz of the fading of every path, 0 for none
   * - ``+echo=E``, ``+echo_db=D``
     - 2, -6
     - longest echo delay in samples, strongest echo in dB
   * - ``+gain_settle=N``
     - 0
     - settling ramp of the gain stage in samples
   * - ``+watchdog=N``
     - 2,000,000
     - clocks before the watchdog fails the test
   * - ``+sample_log=FILE``, ``+record=FILE``
     - none
     - ADC samples and transmitter record for the floating-point receiver
   * - ``+final_frame=L``
     - 0
     - a last frame of L data symbols in the mer_sweep runs
   * - ``+track_gain=G``
     - none
     - TRACK.GAIN written before the frames of the mer runs, for diagnosis
   * - ``+dropout=F``, ``+place=P``, ``+dropout_len=S``
     - signal, random, 200
     - dropout form (signal or slip), where it starts (preamble, signaling,
       guard, data or random) and its length in samples
   * - ``+absorbed_stall``
     - off
     - the absorbed output stall of one symbol period from the dropout's
       start, with 50% ready duty
   * - ``+sco_ppm=E``
     - 0
     - sampling-clock offset in parts per million
   * - ``+reach_error=X``
     - none
     - takes every detection of the reach test at X samples from the middle
       of the cyclic prefix, to explore past the allowed range
   * - ``+port_record=FILE``
     - none
     - transactions at the top's ports, for the port comparison

Radio model
-----------

The transmitter builds each frame exactly as the Waveform section defines it:
the preamble from the x^9 + x^4 + 1 sequence on the even carriers, the
signaling symbol with the BCH-encoded header and its CRC-16, data symbols
with scattered and edge pilots from the x^11 + x^2 + 1 sequence and random
data bits, and a cyclic prefix on every symbol. The generator polynomial is
computed as the product of the minimal polynomials of alpha, alpha^3, ...,
alpha^15 in GF(2^10). The model's self-test runs at the start of every test
(generator degree, zero syndromes and CRC of encoded headers, constellation
power, transform round trip, data carriers per symbol). ``check_bch.py``
compares the encoder with the galois package's BCH(1023, 943) code and checks
that 8 errors are corrected and 9 are not decoded to the sent header.

Time-domain samples are scaled to unit average power. Frames follow each
other back to back or with a gap of silence, and the transmitter is silent
after the last. A partial preamble, which belongs to no frame and is not
recorded, can be sent between frames to provoke a false alarm. Only its
first samples are sent (cyclic prefix included), or its whole length with
the second half of the useful part negated. Every test starts with 3,000 samples of silence and a
warm-up frame (QPSK, L = 2) that no check requires, so that its own frames
meet an AGC that has settled on the signal.

.. list-table:: Channel and front end
   :header-rows: 1

   * - stage
     - model
   * - multipath
     - per antenna, paths with an integer delay in samples, a gain, a phase,
       a Doppler shift in Hz at 10 Msps and, where asked, fading (below)
   * - carrier offset
     - x[n] exp(j 2 pi f n), common to both antennas, with f in cycles per
       sample (e / N for e carrier spacings)
   * - carrier drift
     - from a given sample n0 on, the phase of the carrier offset gains
       pi r (n - n0)^2, where r is the drift in Hz per second divided by the
       square of the 10 Msps rate, on top of the fixed offset
   * - signal steps and dropouts
     - a step in dB from a given sample on, or no signal over a given span,
       per antenna
   * - zeros
     - every converter output of a span is 0 on every antenna, noise
       included, and still reaches the input
   * - noise
     - complex Gaussian per antenna, independent, with variance
       (4/3) 10^(-SNR/10) times the sum of the path powers, so that SNR is
       the per-carrier Es/N0 on data carriers
   * - gain stage
     - input level in dBFS at gain code 0 plus the gain code in dB. A code
       given with ``gain_update`` applies from the fifth sample after the
       strobe, which matches the DELAY reset value of 4. The step is
       immediate unless ``+gain_settle=N`` makes it a linear ramp over N
       samples
   * - ADC
     - rounded to IN_W bits and clipped to the signed range, clips counted
   * - sampling-clock offset
     - from a given sample on, ADC sample n is taken at transmitter time
       n0 + (n - n0)(1 + e 10^-6) for an offset of e ppm, by a 32-tap
       Kaiser-windowed sinc (beta 6), whose error on the waveform is about
       -73 dB. A positive offset is a slow receiver clock
   * - slip
     - the pairs of a span are made but never offered on either input, so
       time passes and the receiver's sample index falls behind the
       transmitter's
   * - phase jump
     - every antenna's signal turned by a given angle from a given sample on
   * - noise burst
     - over a span of one antenna, noise at a given power against the
       received signal's, with the signal kept or removed
   * - truncated frame
     - the last frame queued stops after a given data symbol, while its
       header still announces every symbol

Fading
~~~~~~

With ``+fading=F`` each path of each antenna is multiplied by its own
fading process with the classical (Jakes) Doppler spectrum of maximum
Doppler f\ :sub:`d` = F Hz, on top of the path's Doppler shift. The
process is a sum of M = 32 complex sinusoids,

   a(n) = M^(-1/2) sum over m of exp(j (2 pi f\ :sub:`d` cos(alpha\ :sub:`m`) n / 10^7 + phi\ :sub:`m`)),
   alpha\ :sub:`m` = 2 pi (m + theta) / M,

with theta drawn once per process and every phi\ :sub:`m` once per
sinusoid, uniformly, from a generator seeded by the test's seed. That
generator is kept apart from the one of the data bits and the noise, so a
run with fading sends the same frames as the run without. Arrival angles
equally spaced and turned by a random offset keep any two sinusoids at
different frequencies, so the time average of abs(a)^2 is 1 and that of
a(n + tau) conj(a(n)) is J0(2 pi f\ :sub:`d` tau) to within the truncation
of the sum. The noise variance is set from the mean path powers, so the
SNR of a faded run is its mean SNR.

The radio model's self-test, which runs at the start of every test, checks
24 fading processes at 1.6 kHz, each at 4,000 instants 250 samples apart.
Their mean power must be within 0.05 of 1, and the mean of
a(n + 2000) conj(a(n)) within 0.05 of J0(2.01) = 0.2178 in its real part
and of 0 in its imaginary part. The run fading_stats prints the figures:
a mean power of 1.0025 and an autocorrelation of 0.2188.

The I sample is placed in ``tdata[15:0]`` and the Q sample in
``tdata[31:16]``, each sign-extended from IN_W bits. The gain stage is set to
the receiver's gain code when the hardware reset ends. With ``+sample_log=F``
the ADC samples are written to F as six 16-bit words per pair (I0, Q0, I1,
Q1, and the gain of each antenna at the converter in 1/16 dB).

Checks
------

.. list-table::
   :header-rows: 1

   * - check
     - rule
   * - beat sequence
     - every frame delivered carries data symbols 1 to L in order, each with
       its data carriers in increasing carrier index, each exactly once. The
       first beat has the frame-start flag, the last has tlast, and every
       beat has the frame's constellation and end status normal
   * - frame delivery
     - every frame after the warm-up frame, sent whole after the last
       hardware reset with a good header, is delivered, in order
   * - cut frame
     - only where the test allows it: the closing beat is the next carrier in
       sequence, with the erasure flag, tlast and a cut status
   * - erasures
     - none, unless the test allows them
   * - hard decisions
     - the sign of each LLR is compared with the transmitted bit (a negative
       LLR means 1, and an LLR of 0 counts as an error). The bit error rate
       at 25 dB must stay within the limits below
   * - MER
     - reported for QPSK frames from the LLRs after a least-squares scale.
       Saturated LLRs lower it, so it is not checked against a target
   * - header
     - after each frame start, the header registers (captured flag, status,
       constellation, L, size and guard echoes, frame counter and information
       bits) equal the header sent, and the status is good
   * - gain freeze
     - no gain update from the start of the signaling symbol to the start of
       data symbol 1, and in data symbols only within G/8 + 16 samples of a
       guard interval's start (the sequencer's step point u(s) - G, allowing
       for the timing back-off and the input latency)
   * - erasures in the lock tests
     - a symbol is erased whole or not at all, with LLRs and CSI 0. Only the
       symbols a test marks as spoilt may be erased, and their bits are not
       judged. Every other symbol must be delivered and judged
   * - closing beats in the lock tests
     - a closing beat after an overrun or with the lost-lock status follows
       whole symbols (it is the first data carrier of its symbol). After a
       datapath reset it may follow any carrier. The lost-lock status is
       accepted only on a frame the test names
   * - counters and events in the lock tests
     - the event log is drained every 1,000 clocks. LOCK_LOSS, HDR_FAIL
       and FALSE_ALARM equal their events, LOCK_LOSS agrees with the rises
       of ``irq`` (enabled for LOCK_LOSS alone), ERASED equals the symbols
       erased at the output, FRAME_CUT the closing beats, OVERRUN what the
       test caused, and no RELOCK comes before a LOCK_LOSS. STATUS.LOCK_STATE
       reads searching once the traffic has drained
   * - counters
     - FRAME_OUT equals the frames delivered plus the frames cut, HDR_OK
       is at least the frames delivered, and DETECT equals the detections
       taken from the detector's queue, counted by the testbench at the
       handshake between the detector and the sequencer
   * - handshakes
     - output beats are never withdrawn or changed before acceptance and
       hold no unknown bits, nothing is accepted or presented during the
       hardware reset, APB accesses follow the protocol, and APB read data
       holds no unknown bits
   * - frame order check
     - a concurrent check bound into the receiver compares every output beat
       with the data symbols handed to the pass pipeline for their final
       pass, the frame's L, the marks and the cut (Formal verification,
       Checks in simulation). It does not depend on the test

Zero bit errors at 25 dB is reachable by a pilot-only receiver for QPSK
alone. The floating-point receiver, on the e2e channels below, gives a post-
equalizer MER of about 21 dB with one antenna and 26 dB with two, and bit
error rates up to 4e-4 for 16QAM and 1e-2 for 64QAM with one antenna. The
limits are set with a margin over those figures.

.. list-table:: Bit error rate limits at 25 dB
   :header-rows: 1

   * - constellation
     - one antenna
     - two antennas
   * - QPSK
     - 0
     - 0
   * - 16QAM
     - 1e-3
     - 1e-3
   * - 64QAM
     - 2e-2
     - 2e-3

Tests
-----

Each line of ``dv/top/tests.list`` gives a run name, its seed, its ``-G``
parameters and its plusargs, of which ``+test`` names the run again. A run
name is a test name below, possibly with a suffix naming the variant
(``e2e_256_64qam``, ``builds_1_256_10``). ``+random_init`` marks a run that
must start the receiver from a random initial state, and ``+long`` marks a
long run.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - passes when
   * - e2e_256
     - N = 256, guard 1/16 or 1/4, pilot-only estimation, three frames of
       random or fixed constellation with L from 1 to 8, two static paths
       per antenna (echo of 1 or 2 samples at -10 to -6 dB), 25 dB SNR, CFO
       up to 0.45 spacing, 70% ready duty with random stalls of 50 clocks up
       to one symbol period, at least ten symbol periods apart. Both antenna
       counts
     - every beat in its place, every header delivered, bit errors within
       the limits, gain freeze held, counters right, and irq raised by
       HDR_OK through IRQ_ENABLE and dropped two clocks after IRQ_STATUS is
       cleared
   * - e2e_1024
     - as e2e_256 at N = 1024 (``+log2n=10``) with two frames after the
       warm-up frame, which follows a gap and so gives the early coarse
       position. Both antenna counts
     - as e2e_256
   * - e2e_256_long
     - as e2e_256 with one frame of L = 255
     - as e2e_256
   * - b2b_frames
     - frames A (L from 1 to 4), B (L = 1) and C back to back, the output
       held for one symbol period from the first beat of A's last symbol,
       with no random stalls. Run with 0 and 3 iterations
     - no frame lost, every beat in its place
   * - cfg_midframe
     - a frame at N = 256 with L = 8, then two frames at N = 512. The size
       is written to 512 when the first frame's data symbol 3 starts
     - the first frame is delivered whole at N = 256 and the later frames
       at N = 512
   * - dp_reset_stall
     - a frame with L = 8, the output held once a beat of symbol 2 past
       carrier index 60 is presented, then a datapath reset and a register
       read right after it, then the hold released. A second frame follows
     - the held beat stays presented and unchanged, the register read
       succeeds, the frame is closed by its closing beat, input ready is low
       for exactly the two clocks of the clear, an ID read started in the
       first clock after the clear completes within three clocks, and the
       next frame is delivered
   * - hw_reset_traffic
     - a hardware reset of 13 clocks in data symbol 3 of the first frame,
       then a register write in the first clock after the reset, a read
       back and reconfiguration, then two more frames
     - the write completes within six clocks (the three-edge reset release
       included), the read returns it, and the frames after the reset are
       delivered
   * - hdr_errors
     - four frames at N = 256 and 30 dB whose header codewords are sent
       with 0, 8, 9 and 0 bits flipped
     - the frames with 0 and 8 flips are delivered with the CORRECTED field
       equal to the flips, the frame with 9 is not delivered, HDR_FAIL
       reads 1 and HDR_OK 3, and the four header events of the event log
       carry the status and corrected count that the header model gives for
       each sent codeword. The run hdr_errors_seed2 repeats it with another
       seed
   * - cfo
     - as e2e_256 with 16QAM and a fixed CFO given by ``+cfo_milli``. The
       runs are cfo_1024_int4 (4 spacings at N = 1024, two frames),
       cfo_256_half (0.5 spacing), cfo_256_edge_pos (+15.75 spacings) and
       cfo_256_edge_neg (-15.75 spacings), the last three with three frames
       at N = 256
     - every frame delivered, bit errors within the limits, counters right
   * - preamble_seed
     - N = 256, 16QAM, a CFO of exactly 2 spacings and eight frames with L
       from 1 to 3. The noise gap before each frame (at least 400 samples)
       is stretched so that the frame starts at 5, 21, 37 and so on up to
       117 modulo 128, which moves the preamble window through every
       sixteenth position of the 128-sample period. The run
       preamble_seed_m4 repeats it at -4 spacings
     - as cfo. The bit errors of each frame are printed with its start
   * - cfg_idle
     - two frames at N = 256 (L = 3 and 2), 4,000 samples of noise, then
       two frames at N = 512 with L = 2, 600 samples apart. N = 512 is
       written to FRAME once the last N = 256 frame has been delivered and
       at least 300 samples after its end. No datapath reset is made
     - the write lands before the first N = 512 frame starts, the read back
       matches, and every frame is delivered at its own size with bit
       errors within the limits
   * - false_alarm
     - N = 256. A preamble cut after its cyclic prefix and five eighths of
       its useful part, N/2 samples of noise and a frame with L = 3. Then
       1,500 samples of noise, a whole preamble whose second useful half is
       negated, N/2 samples of noise and a second frame with L = 3
     - both frames delivered with bit errors within the limits and the
       counters right. The event log is emptied after each frame and
       printed, and not checked, because the receiver decides how each
       partial preamble ends (rejected search or cross-correlation, or a
       failed header)
   * - b2b_boundary_stall
     - frames A (QPSK, L = 12), B (16QAM, L = 1) and C (QPSK, L = 3) back to
       back at N = 256, guard 1/16, three iterations, no random stalls. The
       output is held for one symbol period from A's last two beats
     - no frame lost, every beat in its place, bit errors, gain freeze and
       counters right
   * - frame_end_stall
     - frames A (QPSK, L = 4) and B (16QAM, L = 2) at N = 256, guard 1/16,
       no random stalls. During A's last symbol the output is let go for
       one clock at a time, and only while a beat other than the last is
       presented, so that A's last beat is presented with ``tready`` low.
       It is then held for 256 clocks (``c_frame_end_stalled``)
     - the last beat was held, no frame lost, bit errors, gain freeze and
       counters right
   * - output_overrun
     - build N_MAX = 256, so the sample buffer holds 1,024 pairs. A frame
       at N = 256 with L = 12, 4,000 samples of noise and a frame with
       L = 3. The output is held for 14 symbol periods from the first beat
       of the first frame's data symbol 2
     - the first frame ends with exactly one closing beat, of end status 1
       (overrun), the second frame is delivered whole, and OVERRUN and
       FRAME_CUT read 1
   * - builds
     - one frame with L = 2 at N = 256 in each shipped build: antenna count
       1 and 2, N_MAX 256, 512 and 1024, IN_W 10, 12 and 16
     - as e2e_256
   * - detect_rate
     - 40 frames with L of 1 or 2 at N = 256, guard 1/16 and 0 dB per
       antenna. Each frame has a 20 dB step of the received signal at a
       random sample of the frame, up and down in turn. The header checker
       is off, because headers at 0 dB carry channel errors
     - at least 99% of the frames acquired, a frame counting as acquired
       when a good or failed header event is logged for it
   * - random
     - one drawn scenario per seed (see Constrained-random regression).
       Runs random_1 to random_10, one with one antenna and one with
       N_MAX 512
     - the rules of that section
   * - combining
     - static channel with independent noise per antenna and no CFO, two
       frames of 64QAM with L = 8 and three iterations, flat or with a
       second path at -6 dB (2 samples late on antenna 0, 3 on antenna 1),
       branch SNRs of 20 and 20 dB or 20 and 10 dB, at N = 256 and 1024,
       guard 1/16. Eight runs, named by channel, size and SNRs
     - every frame delivered, counters right, LOCK_LOSS and ERASED at 0,
       and the SNR that the hard decisions imply no more than 0.5 dB below
       that of ideal combining (see Combining). The MER is reported
   * - deep_null
     - two antennas at 20 dB on a flat channel, frames A (L = 24), B
       (L = 16) and C (L = 24). Antenna 1 goes 30 dB down
       (deep_null_atten), or carries noise alone (deep_null_off), from the
       start of A's data symbol 4 to the start of C's data symbol 12, so
       frame B is received with antenna 1 in the null throughout
     - every frame delivered with every carrier, no erasure (beats and
       ERASED), no loss of lock (LOCK_LOSS and the event log), gain freeze
       and counters right, and frame B's MER no more than 0.5 dB below
       ideal reception on antenna 0 alone
   * - build_traffic
     - in each of the twelve shipped builds: the build's largest N, guard
       1/16, three iterations, two frames of each constellation with L
       from 2 to 6
     - as e2e_256, without the interrupt check
   * - reset_hardware
     - a hardware reset of 12 to 40 clocks in data symbol 3 of a frame,
       with the output always ready. After it, a FRAME write whose setup
       phase falls in the first clock after the reset ends (the clock
       after the third rising edge after ``rst_n`` rises). A second reset
       in the next frame is followed in the same way by an ID read
     - in reset, up to the third rising edge after ``rst_n`` rises, the
       input ready, output valid, gain update, ``pready`` and
       ``irq`` are low and the gain codes 0. In the first clock after it
       the sample presented on each stream is taken and the output is
       ready. Each access completes with its one wait state (four clocks
       from the call, one before the setup phase), the write reads back,
       HDR_STATUS and FRAME_OUT read 0, FRAME reads its reset value after
       the second reset, the first gain update of each antenna after each
       reset carries INIT_GAIN, and the frames after the resets are
       delivered. No beat can be presented in the first clock after
       either reset (the hardware reset drops the frame, and the clear of
       a datapath reset follows the closing beat), so the output access
       is a ready output that must take no stray beat
   * - reset_datapath
     - a datapath reset in data symbol 2 of a frame with the output always
       ready. The input is paused before the write and resumed in the
       first clock of the clear, so that each stream presents a sample in
       the clear. An ID read is started so that its setup phase falls in
       the first clock after the clear
     - input ready low for exactly two clocks, the sample of each stream
       taken in the first clock after the clear, the read completes with
       its one wait state and returns the ID, the frame is closed by one
       closing beat, FRAME and every counter are kept, the first gain
       update of each antenna after the clear carries INIT_GAIN, and the
       two frames after it are delivered

Loss of lock and acquisition tests
----------------------------------

These runs are listed in ``dv/top/tests_lock.list`` and
``dv/top/tests_sync.list``. The lock runs enable ``irq`` for LOCK_LOSS alone
and take each rise as the loss-of-lock flag, clearing it at once. The delay
to the flag is counted in symbol periods of 8 (N + G) clocks from the clock
in which the radio makes the first sample of the disturbance. The frames to
a correct header are counted from the dropout's start over the frames whose
signaling symbol ends after it, up to and including the first one that is
delivered or closed with a correct header. A frame that was hit in its
preamble or signaling symbol therefore counts as one.

A symbol is spoilt by a dropout when its FFT window, u(s) - G/8 to
u(s) + N - G/8 widened by 8 samples on each side, meets the dropout. After a
slip every later symbol of the frame is spoilt, because its window no longer
lies where the receiver places it.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - passes when
   * - dropout
     - frames A (16QAM, L = 4), F (QPSK, L = 16 at N = 256, 10 at 1024), B
       (16QAM, L = 4) and C (16QAM, L = 3) back to back, F alone in QPSK so
       that it is still matched when its first symbol is spoilt. A
       200-sample dropout starts in F: in the preamble, in the signaling
       symbol, in a guard interval (wholly inside it when G is longer than
       the dropout) or in a data symbol. The signal
       is lost with the noise still arriving (``signal``) or the samples
       never reach the input (``slip``). The runs are dropout_N_FORM_PLACE
       with ``_one_ant`` for one antenna and ``_stall`` for the absorbed
       stall
     - loss of lock is flagged within 4 symbol periods and never before the
       dropout, a correct header is delivered within 2 frames, every frame
       that the dropout does not reach in its preamble or signaling symbol
       is delivered whole with every unspoilt symbol judged and none erased
       (B may be lost after a slip in F's last three symbols, whose flag
       comes after B's detection and leaves it stale),
       F ends by its count or with the lost-lock closing beat (a detection
       in holdover, false or not, ends it, as the Loss of lock and holdover
       section states), and the counters, events and lock state are right.
       The run prints whether F ended early
   * - dropout runs of the tail check
     - the dropout run with its options: ``+place=last`` and
       ``+place_offset`` place the slip at a fixed offset into F's last data
       symbol (negative into the one before), ``+dropout_len`` sets its
       length, ``+next_qpsk`` sends B in QPSK, ``+jump_last`` turns the
       phase by 180 degrees at F's last data symbol. The runs are
       dropout_1024_slip_tail_erase (200 samples from 150 before F's end,
       one antenna, stall), dropout_256_slip_tail_erase (from 60 before),
       dropout_256_slip_small_erase (32 samples from 20 before),
       dropout_1024_slip_prev_erase (from 150 before the end of L - 1),
       dropout_1024_g4_slip_tail and dropout_1024_g4_slip_end (guard 1/4,
       from 132 and 60 before),
       dropout_1024_slip_tail_jump (jump, then a slip from 20 before), and
       dropout_1024_zeros_next_preamble and dropout_256_zeros_next_preamble
       (a signal dropout from B's guard start), and dropout_256_slip_hidden
       (from 10 before F's end, so that B's preamble is hidden while F's
       last mark stays good)
     - as the dropout run, and with ``+require_erased`` every data symbol of F
       whose window holds samples from after the slip leaves as erasures or
       not at all, with ``+reject_next`` B is not acquired, and with
       ``+flag_free`` no loss of lock is required (a slip within the guard's
       reach). B, when delivered, has no bit error in QPSK
   * - dropout runs of the halves check (``dv/top/tests_halves.list``)
     - the dropout run with the options above. dropout_256_signal_spoilt
       and dropout_512_signal_spoilt_stall place a signal dropout from 171
       and 537 samples after F's end, over the end of B's preamble and its
       signaling symbol (the geometry of the two make dropout runs that
       delivered B with bit errors). dropout_1024_slip_early_whole slips
       200 samples from 150 before F's end, so that B arrives early and
       whole. dropout_1024_slip_guard_whole is dropout_1024_slip_tail_jump
       without ``+reject_next``. dropout_256_slip_next_half,
       dropout_1024_slip_next_half, dropout_256_slip_next_tail and
       dropout_1024_slip_next_tail slip from the middle or three quarters
       of B's useful part, and dropout_256_signal_next_start drops the
       signal from 32 samples before F's end. ``+step_next`` and
       ``+step_db`` step the received level of every antenna at an offset
       from B's start, with a dropout of one sample and ``+flag_free``:
       dropout_256_step_next_half (20 dB, 4 samples before the end of the
       first half), dropout_256_step_next_end (30 dB, 4 before the end of
       the useful part) and dropout_1024_g4_step_next_half (guard 1/4,
       20 dB, 60 before the end of the first half)
     - as the dropout run, and with ``+accept_next`` B is delivered. With
       ``+step_refused`` (the step runs) the step clips B's seeding or
       signaling window, so B is not acquired and a good header is refused
       for its range (FALSE_ALARM detail 4)
   * - record_expiry
     - N = 256, 6 dB SNR, so that no pause is seen. F (L = 4), then a gap of
       the sample buffer's depth plus 4 (N + G), then B (L = 3)
     - the record of F's end has lapsed D + 2 (N + G) after it (a
       hierarchical check of the sequencer's boundary part), F and B
       delivered, the counters, events and lock state right
   * - hold_input_stop_256
     - N = 256, guard 1/16, QPSK. A (L = 3) and F (L = 4) back to back, the
       input stopped from 8 samples after F's end for four symbol periods,
       then 3,000 samples of silence and C (L = 3)
     - F's last symbol leaves as data within two symbol periods of the
       input's stop and before it resumes (the hold ends after 8 (N + G)
       clocks without a pair), A, F and C delivered whole, no loss of lock
   * - hold_guard_change_256
     - N = 256. F (QPSK, L = 5, guard 1/16), B (16QAM, L = 4, guard 1/4) and
       C (QPSK, L = 3, guard 1/16) back to back, FRAME written with the next
       frame's guard at the start of F's and B's data symbol 2
     - every frame delivered whole with no erasure, no loss of lock and no
       false alarm
   * - hold_frame_write_1024
     - A (L = 3) and F (L = 4) at N = 1024, 600 samples of silence, B
       (L = 4) and, after 3,000 samples, C (L = 2) at N = 256, guard 1/16.
       FRAME is written for N = 256 100 samples after F's end, while F's
       last symbol is held
     - every frame delivered whole with no erasure, no loss of lock and no
       false alarm. The watch keeps F's N + G until B is taken and B's from
       then on, so the pause ends the transmission at B's take and F's last
       symbol leaves as data (compared with the lock supervisor model)
   * - hold_dp_reset_256
     - N = 256, QPSK. A (L = 3), F (L = 4), then noise at the signal's power
       for four symbol periods, so that no pause is seen, silence, B
       (L = 3) and C (L = 2). A datapath reset is written once F's symbol 3
       has left and symbol 4 is held
     - F closed at symbol 4 with the flush status and its last symbol
       neither delivered nor erased, no loss of lock, A, B and C delivered
       whole
   * - pause_gap_147_256, pause_gap_108_256_1ant, pause_gap_314_256
     - N = 256, guard 1/16, 35 dB. Eight QPSK frames of one data symbol,
       each followed by noise, 147 samples long (two antennas), 108 (one
       antenna) or 314 and 334 in turn, so that a short frame ends while
       its header result is pending and the next preamble follows the gap
     - every frame delivered whole with no erasure, and no loss of lock
   * - pause_size_change_1024
     - F (L = 2) at N = 1024, 16 samples of noise, B (L = 2) at N = 256,
       then noise, three iterations. FRAME is written for N = 256 at F's
       first data symbol
     - every frame delivered whole with no erasure, no loss of lock and no
       false alarm
   * - spoilt_step_down_256_1ant, spoilt_step_down_256_2ant
       (``dv/top/tests_spoilt.list``)
     - N = 256, guard 1/16, 30 dB, one and two antennas. Five 16QAM frames,
       each after 300 to 400 samples of noise 30 dB below its level. At a
       random sample 40 to 200 of each preamble the whole input steps down
       by 20 dB, and it steps back at the frame's end
     - every frame delivered whole, no good header refused and no false
       alarm. A loss of lock from the drop is allowed
   * - frame_end_noise_256_1ant, frame_end_noise_256_2ant
       (``dv/top/tests_frame_end.list``)
     - N = 256, guard 1/16, 35 dB. Twelve QPSK frames of one or two data
       symbols, each ending into 520 to 580 samples of noise, with the
       signal of each frame's last three samples 10 dB down
       (``+faint``), so that the level window across the end holds a few
       weak samples. No sample is lost
     - every frame delivered whole with its last data symbol sent as data,
       no loss of lock and no false alarm
   * - tail_weak_256_1ant, tail_weak_256_1ant_s9712, tail_weak_256_2ant
       (``dv/top/tests_frame_end.list``)
     - the frames of frame_end_noise on a static single path at -90 dBFS
       after 20,000 samples of noise, so the AGC stops at its top gain code
       and the converter sees the signal a few dB above the power floor.
       Level windows and single samples of such a signal read below the
       floor by chance
     - every frame delivered whole with its last data symbol sent as data
       and no loss of lock
   * - dropout_256_signal_end_1ant_stall (``dv/top/tests_frame_end.list``)
     - the ``make dropout`` placement of seed 7702 as a fixed run, a last
       frame that ends into noise
     - as the dropout run
   * - frame_end_dropout_256, frame_end_dropout_256_flag
       (``dv/top/tests_frame_end.list``)
     - N = 256, guard 1/16, both antennas at 17 dB, 16QAM. A (L = 3), F
       (L = 4), 300 samples of noise, B and C (L = 3). A signal dropout of
       200 samples over [E - 30, E + 170) of F, with the receiver noise
       still arriving, so F's last FFT window holds about 28 noise samples
       and no preamble is touched
     - F's last data symbol erased or sent with no bit error, A and C
       delivered whole. The channel alone leaves the 16QAM bit error rate
       near 2e-3 at 17 dB, so the limit of the clean runs is not applied.
       The dropout lasts 20 microseconds at 10 Msps, so with
       ``+require_flag`` loss of lock must also be flagged within 4 symbol
       periods and a correct header come within 2 frames (target 4)
   * - slip_long_holdover
     - N = 256, guard 1/16. Frames A (L = 3), F (L = 24), B (L = 3) and C
       (L = 2) back to back, and a slip of 2 (N + G) + 50 samples starting
       in F's data symbol 19, so that B's preamble arrives while F's count
       still runs
     - loss of lock within 4 periods of the slip's end (the receiver sees
       nothing of it before), F closed by the lost-lock closing beat at a
       symbol that fits the detection of B's preamble (the symbols whose
       windows end before its coarse position are sent, and those whose
       windows end before the sample at which it is taken may be), the
       symbols before the slip delivered and judged, A, B and C delivered
       whole
   * - holdover_false_alarm
     - N = 256. F announces L = 30 and sends 6 data symbols, then 4 symbol
       periods of silence, a preamble whose second useful half is negated,
       N/2 + 600 samples of silence and frames B and C
     - loss of lock within 4 periods of the silence, the negated preamble
       drawing a false alarm or a failed header, F closed by the lost-lock
       closing beat at a symbol that fits a detection taken after the
       silence began, symbols 1 to 6 of F judged and not erased, A, B and C
       delivered whole
   * - bad_symbol_single, bad_symbol_pair
     - N = 1024, guard 1/16, 16QAM. F (L = 24) and B (L = 3). Data symbol 10
       (pilot phase 2), or symbols 10 and 11, carry noise alone at the
       signal's power on every antenna, so the input power stays level
     - the bad symbols and no others are erased, the three symbols on each
       side of them are judged with the 16QAM bit error limit, one bad
       symbol loses no lock, two flag it within 4 periods and log one RELOCK
       when the good symbols come back (unless a detection in holdover ends
       F first), no overrun, B delivered whole and F ended by its count or
       by a detection in holdover
   * - bad_symbol_held_1024_it0, bad_symbol_held_1024_it3
     - as bad_symbol_single, on two paths (the second 8 samples late, 6 dB
       down) fading at 276 Hz, 30 dB per antenna, TIME_INTERP = 2, with no
       and with three iterations on one seed, so that the neighbours of the
       bad symbol hold pilots over it
     - as bad_symbol_single; ``make lock-mer`` also requires the
       neighbours' MER with three iterations to be no lower than without
   * - phase_jump_90, phase_jump_180
     - N = 256, QPSK. F (L = 16) and B (L = 3). Every antenna turned by 90
       or 180 degrees from the start of data symbol s, drawn from 5 to 12
     - loss of lock within 4 periods of the jump, symbol s erased, symbols
       1 to s - 4 judged and none before s erased, B delivered whole and F
       ended by its count or by a detection in holdover.
       Symbols s - 3 to s - 1 are not judged, because their time
       interpolation reaches pilots after the jump, and symbols from s on
       may be erased
   * - hdr_fail_run
     - N = 256. A good frame, three frames whose headers carry 9 bit errors
       (600 samples apart), then two good frames
     - at least three HDR_FAIL events (a detection inside a failed frame's
       data can fail a header too), loss of lock within 4 periods of the first
       failed signaling symbol's end, no beat of a failed frame, the good
       frames delivered whole
   * - dp_reset_holdover, dp_reset_midsymbol
     - N = 256. F (L = 16) between good frames. The output is held once a
       beat of F is presented, then a datapath reset is written and the hold
       released after 200 clocks. In dp_reset_holdover the hold starts at
       carrier index 100 of symbol 8 after a 200-sample slip in symbol 4 has
       been flagged, in dp_reset_midsymbol at carrier index 40 of symbol 3
       while locked
     - F ends with the beats sent before the reset and the closing beat at
       the next carrier with the flush status, the frames before and after
       it delivered whole, counters and lock state right
   * - sco
     - a sampling-clock offset of +50 or -50 ppm over the whole run, N = 256
       and 1024, guard 1/16, 16QAM, a frame of L = 255 and a frame of L = 3.
       The runs are sco_N_p50 and sco_N_m50. At N = 1024 the CI runs send
       L = 96 (``+sco_symbols``) to keep within the CI time, and
       ``make lock-mer`` runs them at L = 255
     - both frames delivered whole with no erasure, no loss of lock, bit
       errors within the limits (printed per quarter of the long frame).
       ``make lock-mer`` measures the MER against the same run without the
       offset
   * - xcorr_reach
     - N = 256, 512 and 1024 at guards 1/4, 1/8 and 1/16, with DET and
       XCORR set as the Preamble detector section gives for N. Four frames
       (16QAM, L = 3) after 1,500 samples of silence each, whose detections
       are taken at -E, +E, -E/2 and +E/2 samples from the middle of the
       cyclic prefix (E = 60, 96 and 127, the allowed coarse timing error).
       The runs are xcorr_reach_N_gG
     - every frame detected, acquired with its correct timing and delivered
       whole with bit errors within the limits, no false alarm, counters
       right
   * - acq_random
     - four frames (three at N = 1024) of random constellation and L from 1
       to 4 after random gaps, with a CFO drawn within 15.75 spacings, an
       echo of up to N/32 samples at -10 to -6 dB, and each detection taken
       at a coarse error drawn within plus or minus E, on fixed seeds
     - every frame delivered whole, bit errors within the limits, DETECT
       equal to the detections taken, no FALSE_ALARM and no HDR_FAIL, and
       HDR_OK equal to the frames sent and the warm-up frame
   * - skew_flush_256
     - N = 256, two antennas. Frame A (L = 8), a gap of 2,000 samples,
       B (L = 3), 500 samples and C (L = 2). Once the output is in A's data
       symbol 2, antenna 1 offers none of its next 12 samples, then
       antenna 0 none of its next 12, so antenna 0 runs more than 8 samples
       ahead of the pairing and the counts agree again afterwards
     - one skew error: SKEW and FRAME_CUT rise by one, one SKEW event, A
       closed by one closing beat of end status 2, input ready low for
       exactly two clocks, the first gain update of each antenna after the
       clear carries INIT_GAIN, B and C delivered whole, bit errors within
       the limits
   * - skew_stall_256, skew_stall_dp_reset_256
     - as skew_flush_256, but the output is held on a presented beat of A's
       data symbol 2 before the skew, antenna 1 and then antenna 0 offer
       none of 10 samples, and the hold lasts 600 clocks past them. In
       skew_stall_dp_reset_256 CONTROL.DP_RESET is written first, so the
       skew error comes while that flush waits for the closing beat
     - the held beat stays presented, no clear while the closing beat
       waits, then exactly one clear of two clocks after the closing beat,
       SKEW, its event and FRAME_CUT up by one, A closed with end status
       2, B and C delivered whole, and no failed assertion
   * - acq_restart_cut_1024
     - N = 1024, guard 1/8, the detector settings of the Detector section,
       one static path at 35 dB. Noise from the first pair after the
       hardware reset and a frame from pair 126, so that the detector's run
       on its preamble starts at the first valid metric after the restart
       that the size write causes. A second frame follows 3,000 samples
       later
     - both frames acquired (refinement inside the cyclic prefix and a
       header result) and delivered whole
   * - acq_restart_cut_1024_0db
     - as acq_restart_cut_1024, at 0 dB SNR per antenna with guard 1/16 and
       the first frame from pair 120
     - the first detection within the allowed coarse timing error of the
       middle of the first frame's cyclic prefix, and the first frame
       acquired
   * - acq_restart_cut_1024_g4_193, acq_restart_cut_1024_g4_307,
       acq_restart_cut_1024_g4_399
     - as acq_restart_cut_1024, with guard 1/4 and the first frame from
       pair 193, 307 or 399, on draws whose cut runs ended late enough that
       a fixed cut length placed them beyond the allowed error
     - as acq_restart_cut_1024, and the first detection within the allowed
       coarse timing error of the middle of the first frame's cyclic prefix
   * - acq_size_change_256_1024, acq_size_change_256_1024_seed2
     - a frame at N = 256, guard 1/4, QPSK, L = 4 on one static path at
       35 dB. In its data symbol 2 FRAME, DET and XCORR are written for
       N = 1024 and guard 1/16, and a frame at the new size starts 16
       samples after the first one ends
     - both frames acquired and delivered whole, with no erasure
   * - idle_start_halves_state
     - from the random start, a second hardware reset during which the
       halves check's unreset result is forced to whole and not known,
       then 4,000 clocks with no input and one QPSK frame
     - no failed assertion, and the frame delivered
   * - zeros_preamble_256, zeros_preamble_1024
     - F (16QAM, L = 4) and B (QPSK, L = 6) back to back, then three symbol
       periods of silence and C (16QAM, L = 3). The converter gives zeros,
       noise included, on every antenna from B's start over its cyclic
       prefix and the first half of its preamble's useful part, and no
       sample is lost. The runs ending in ``_early`` start the zeros G
       (N = 256) or G/2 (N = 1024) samples before B, in F's last window
       (``+zeros_from``, ``+zeros_len``)
     - F and C delivered whole, and B either not delivered or delivered with
       no bit error in the symbols it does not erase. F's last symbol leaves
       erased by the tail check, or as data within the 16QAM bit error
       limit, in every run
   * - acq_edge_256, acq_edge_1024
     - guard 1/16, DET and XCORR as the Preamble detector section gives for
       N, an echo of up to 8 (N = 256) or 32 samples (N = 1024) at -6 to
       -10 dB. Six 64QAM frames of L = 4 after 3,000 samples of silence
       each, whose detections are taken at 0, -E, +E, 0, -E and +E samples
       from the middle of the cyclic prefix, as in the reach test
     - every frame delivered whole with no erasure and its bit errors within
       the 64QAM limit, and the mean pilot SNR of the data symbols of each
       frame taken at -E or +E no more than 1.5 dB below the mean over the
       frames taken with no error
   * - boundary_stall_512_output, boundary_stall_512_preamble
     - N = 512, guard 1/16, three iterations. A (QPSK, L = 12), B (16QAM,
       L = 1) and C (QPSK, L = 3) back to back, 50% random ready duty, and
       the output held for one symbol period, from A's last two beats
       (``_output``) or from half a symbol period before B's preamble
       arrives (``_preamble``)
     - every frame delivered, no sample lost, no overrun and no cut, bit
       errors, gain freeze and counters right

The coarse error is placed by injection. While the detector presents a
detection (``det_valid``) whose position lies within N/2 of a frame's cyclic
prefix, the testbench forces the top level's ``det`` to the middle of that
prefix plus the chosen error, keeps it until the sequencer has taken it
(``det_valid`` and ``det_ready``), and releases it. The receiver counts
samples exactly as the radio makes them in these runs, because no sample is
lost and no datapath reset is made. A preamble cannot be shaped to land the
detector's own position at these extremes: the plateau rule places a run
longer than 5N/4 by its end, silencing the cyclic prefix moves it late by at
most G/2, and a periodic part reaching N/2 ahead of the useful part adds a
second copy of the cross-correlation's reference. The detector's own
placement is covered by the e2e, cfo and detection runs.

``make dropout`` runs the dropout test on three seeds (``RUNS=n`` changes
it) for every combination of N = 256, 512 and 1024 (guard 1/16), both forms,
two placements, one and two antennas, and with and without the absorbed
stall, 144 runs in all. The placement is random over frame F
(``+place=random``) or random over F's last data symbol and B's preamble
(``+place=end``), where a slip can hide B's preamble and a signal dropout can
spoil it. The script prints the worst delay to the flag, the worst frames to
a correct header and the number of frames that a detection in holdover ended
early, for each combination and overall. It fails when a run fails,
when a run gives no figure, or when a worst figure is past its limit.

``make lock-mer`` runs the sco and bad_symbol tests with the equalizer probe
of ``make mer``. It runs each sco test again on its seed without the offset
and fails when the long frame's MER falls more than 1.0 dB below that run's.
For the bad-symbol runs it compares the MER of the three symbols on each
side of the bad ones with that of the frame's other symbols, with the same
margin, and for the held-symbol pair it compares the neighbours' MER with
three iterations against that without, which must not be lower. The output carries soft bits only, which saturate at the SNRs
where a 1 dB loss shows, so the MER is not measured in ``make test``.

Detection runs
~~~~~~~~~~~~~~

The detection runs of ``dv/top/tests_acq.list`` take every frame at 0 dB SNR
per antenna on the two-path channel with a 20 dB level step at a random
sample of the frame, and require 99% of the frames found with their timing
(Preamble detector, Verification). The short runs cover every size, the
one-antenna build and a null antenna. ``make detect`` runs the same tests
with 500 frames and the noise runs with 200,000 samples.

A frame whose preamble or signaling symbol clips at a step up, or the first
frame after the lead-in while the AGC still attacks, can be refused for its
range (FALSE_ALARM detail 4, Spoilt acquisitions in the interface document). The detector found its preamble, so the step
window and settings runs leave such refusals out of their count of false
alarms, and a frame is found when its header result is logged, refused or
not.

.. list-table::
   :header-rows: 1

   * - run
     - build and channel
     - frames in the short run
   * - acq_detect_256, acq_detect_512, acq_detect_1024
     - two antennas
     - 100, 60 and 40
   * - acq_detect_one_ant_256, acq_detect_one_ant_1024
     - one antenna, threshold 77
     - 60 and 20
   * - acq_detect_null_256
     - two antennas, the signal of antenna 1 30 dB down from the start
       (``+null_db=30``), its noise unchanged
     - 60

Lock and acquisition results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One run of every line of ``dv/top/tests_lock.list`` and
``dv/top/tests_sync.list`` with the simulator, on the design as it stood
when this table was written. Failing runs stay in the lists and are named in
``dv/known_failures.txt``.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - figure or first failure
   * - dropout runs, slip_long_holdover, holdover_false_alarm,
       bad_symbol_single, bad_symbol_pair, phase_jump_90, phase_jump_180,
       hdr_fail_run, dp_reset_midsymbol
     - pass
     - loss of lock 0.10 to 0.77 symbol periods after a signal dropout and
       1.93 to 3.46 after a 200-sample slip, 2.44 after the end of the long
       slip, 1.62 after a phase jump and 2.55 after two bad symbols; a
       correct header within 1 or 2 frames. hdr_fail_run saw four header
       failures for the three frames sent with 9 bit errors
   * - dropout_1024_slip_data
     - fail
     - 29 QPSK bit errors in the symbols before the slip, because the first
       two misplaced symbols (data symbols 7 and 8 of 10) keep a good mark
   * - dp_reset_holdover
     - fail
     - after the datapath reset the symbol buffer's assertion reports an
       FFT write into a slot that is not allocated, on every clock
   * - sco_256_p50, sco_256_m50
     - pass
     - no bit error in 255 symbols
   * - sco_1024_p50, sco_1024_m50
     - fail
     - symbols erased and lock lost from about data symbol 40, the same
       with no offset: the common-phase loop oscillates at N = 1024 with
       TRACK.GAIN at its reset value
   * - xcorr_reach at every N and guard, acq_random_512, acq_random_1024,
       acq_random_256_one_ant
     - pass
     -
   * - acq_random_256
     - fail
     - 73 bit errors in 3,150 64QAM bits (limit 2e-3) in a frame of
       L = 3 on an 8-sample echo at -10 dB, also with no CFO
   * - skew_flush_256
     - pass
     - one skew error, the frame in flight closed with status 2, input
       ready low for two clocks, SKEW and its event equal to the model's
   * - skew_stall_256, skew_stall_dp_reset_256
     - pass
     - one SKEW count and event, one clear of two clocks two clocks after
       the closing beat, and the stalled frame's reads equal to the model's
   * - acq_restart_cut_1024
     - fail
     - the cut run is placed 60 samples after u - G/2 and both frames are
       taken, but the transaction model still places a cut run as a run of
       7N/8 and differs from the plateau on. It failed while the span
       energy kept the burst's lead beats, which reach 39 samples before
       the first pair
   * - acq_restart_cut_1024_0db
     - fail
     - the cut run is placed 57 samples before the middle of the cyclic
       prefix, p + d0 is the first pair, and the first frame is refined to
       its first useful sample. The run fails on the transaction model,
       which still places a cut run as a run of 7N/8. With that length the
       design placed the run 121 samples early, p + d0 lay 64 samples
       before the first pair, and the design rejected the candidate
   * - acq_restart_cut_1024_g4_193, acq_restart_cut_1024_g4_307,
       acq_restart_cut_1024_g4_399
     - fail
     - both frames delivered with no bit error and no false alarm, the cut
       runs placed 108, 108 and 97 samples after u - G/2. The transaction
       model, which still places a cut run as a run of 7N/8, puts them 140,
       140 and 129 samples late and loses the first frame, as the design
       did with that length
   * - acq_size_change_256_1024, acq_size_change_256_1024_seed2
     - fail
     - every frame delivered with no bit error, no false alarm, no loss of
       lock and no erasure. The run on the first preamble at N = 1024 is
       cut and placed 83 samples after u - G/2 (19 with the fixed length of
       7N/8), and the transaction model, which keeps that length, differs
       from the plateau on
   * - idle_start_halves_state
     - pass
     - no failed assertion, the frame delivered
   * - zeros_preamble_256, zeros_preamble_1024, zeros_preamble_256_early,
       zeros_preamble_1024_early
     - pass
     - B is rejected, except in zeros_preamble_256_early, where it is
       delivered with no bit error. F and C are delivered whole. Where the
       zeros reach F's last window (14 of its 256 samples, or 32 of 1,024),
       the tail zero flag erases that symbol. Before the flag, the
       zeros_preamble_256_early run judged it and failed with 16 bit errors
       in its 704 16QAM bits under a good mark
   * - acq_edge_256, acq_edge_1024
     - pass
     - the frames taken at -E and +E show the pilot SNR of those taken with
       no error (per symbol, N = 256: 25.7 to 30.9 dB against 24.9 to
       29.7 dB, N = 1024: 26.3 to 28.7 dB against 26.4 to 28.4 dB), with no
       erasure and no bit error. Before the seed job they
       failed with a mean pilot SNR of 13.7 to 18.6 dB (N = 256) and 18.9 to
       20.4 dB (N = 1024) against 27.6 and 27.2 dB
   * - hold_input_stop_256, hold_guard_change_256, hold_frame_write_1024,
       hold_dp_reset_256
     - pass
     - with the input stopped, F's last symbol leaves 2,612 clocks after the
       stop (symbol period 2,176 clocks). hold_frame_write_1024 failed on a
       model difference until the text fixed that a take changes N + G for
       the watch and that the end of a transmission comes before a missed
       frame in one clock
   * - boundary_stall_512_output, boundary_stall_512_preamble
     - pass
     -
   * - frame_end_noise_256_1ant, frame_end_noise_256_2ant,
       dropout_256_signal_end_1ant_stall
     - pass
     - every last data symbol sent as data. With the zero flag on the
       window's mean, 4 of 12 and 1 of 12 last symbols and the seed 7702
       run's last symbol of frame 4 left as 175 erasures each
   * - spoilt_step_down_256_1ant, spoilt_step_down_256_2ant
     - pass
     - every frame taken, no header refused and no symbol erased. With the
       zero flag on the peak alone, the last data symbol of 4 and 5 of the
       5 frames was erased, because the stepped signal's window peaks lie
       near the floor. With the weakest level over blocks of 256 pairs,
       frame 1's good header was refused
   * - frame_end_dropout_256, dropout_256_noise_last_16qam
     - pass
     - F's last data symbol erased, with every model comparison equal. With
       the zero flag only after a fall within the period and on silent
       peaks, it left as data with 91 bit errors in 704 bits
       (frame_end_dropout_256) and no loss of lock was flagged. In
       frame_end_dropout_256 the dropout is not declared at all, so no
       LOCK_LOSS follows it
   * - frame_end_dropout_256, frame_end_dropout_256_flag,
       dropout_256_noise_last_16qam, tail_weak_256_1ant,
       tail_weak_256_1ant_s9712, tail_weak_256_2ant, gap_weak_1024
     - pass but for the model comparisons
     - with the fall of the signal at the frame's end, F's last data symbol
       is erased and loss of lock is flagged 0.12 symbol periods after the
       dropout, whose noise lies about 1 dB below the floor so that no
       power drop completes. No data symbol of the weak runs is erased and
       no lock is lost, where the zero flag on a single window below the
       floor, the peak compared with the floor alone and the drop dated from
       its run's first pair erased 10, 5 and 3 last data symbols of the
       tail_weak runs and 2 of gap_weak_1024, and lost lock once in two of
       the tail_weak runs. The model still follows those rules, so its
       output, decisions and lock events differ
   * - pause_gap_147_256, pause_gap_108_256_1ant, pause_gap_314_256,
       pause_size_change_1024
     - pass, pause_size_change_1024 fails
     - no loss of lock. With the count restarted at RUN from a pause's
       first pair and the drop rules before, they lost lock 1, 2, 4 and 1
       times. In pause_size_change_1024 the run on B's preamble is cut and
       placed as a run of 192 (N = 256, guard 1/16), and every frame is
       delivered whole, but the transaction model places it as a run of
       7N/8 (224) and differs from the plateau on

``make dropout RUNS=1`` (48 runs, one seed per combination) on the design
with the tail zero flag on a fall by the mean by W + 7, the weakest level
reaching back no further than the block before the latest, the drop over a
frame's end declared while searching and the watch period of the size in
use passed every run with every model comparison equal. The worst delay to
the flag was 3.81 symbol periods (N = 256, two antennas, with the stall, a
signal dropout over the end of F), and the first correct header came within
2 frames in every run. Seed 10900 of 1024_signal_end_1ant_stall, declared
while searching, was flagged 0.11 periods after the dropout began.

``make dropout`` (144 runs) on the design with the tail zero flag on the
level window's peak, the weakest level since the drop began and the
missed-frame count that stands at 0 through a pause passed every run with
every model comparison equal, seed 7702 of 256_signal_end_1ant_stall
included. The worst delay to the flag was 3.81 symbol periods (N = 256, two
antennas, a signal dropout over B's preamble, declared 3 periods after the
pause ends), against 3.60 with the count of before, and the first correct
header came within 2 frames in every run.

``make dropout`` (144 runs, the default of three seeds per combination) on
the merged design with the shorter missed-frame count and the tail flags
flagged loss of lock in every run, never before the dropout. The worst delay
was 3.60 symbol periods (N = 256, a signal dropout over B's preamble, by the
3.5-period count from the pause), against the limit of 4, and the worst for a
slip 3.34 periods (N = 256, two antennas, with the stall). Every model
comparison was equal. The first correct header came within 2 frames in 141
runs. Five runs failed on the testbench's own checks and are listed as known
failures: in three (dropout.256_slip_end_2ant.8202,
dropout.256_slip_end_1ant.8400, dropout.1024_slip_1ant.11200) the slip is
flagged at 2.08, 1.67 and 1.88 periods, B is rejected as early, and C's header
fails with a common phase of about -156 degrees on its signaling symbol, so
no correct header follows; the same happens with the lock supervisor of
before the change. In two (dropout.256_signal_end_1ant.7600 and
dropout.512_signal_end_2ant_stall.9102) a signal dropout spoils the end of
B's preamble, and B is taken with a good header and delivered with 9 and 21
bit errors under good marks.

On the design with the stop record, the tail zero and tail stop flags and
the seed job (before the seed job took symbol 1), ``make dropout`` ran 144
placements (N = 256, 512 and 1024, both forms, random and end placements,
one and two antennas, with and without the absorbed stall) with no model
difference in any run. Loss of lock was flagged within 3.60 symbol periods
(a signal dropout over the next preamble at N = 256) and after a slip
within 3.34, in every run, and a correct header came within 2 frames in
every run but the three below. Five runs failed
on the testbench's own checks. In three slips the candidate rejected as
early left its acquisition results for the next one's seed, so that frame's
header failed. The seed job's symbol 1 has since removed this, and the four
tail runs of the lock list that showed it pass. In two signal dropouts
over B's preamble (256_signal_end_1ant seed 7600, 512_signal_end_2ant_stall
seed 9102) B was delivered with 9 of 7,708 and 21 of 15,452 16QAM bit
errors in its first data symbol under good marks.

.. list-table:: Post-equalizer MER of the lock runs, ``make lock-mer``
   :header-rows: 1

   * - run
     - measured
     - against
     - difference
   * - sco_256_p50
     - 26.37 dB over 255 symbols
     - 26.55 dB, same run without the offset
     - -0.18 dB
   * - sco_256_m50
     - 23.91 dB
     - 24.04 dB, same run without the offset
     - -0.13 dB
   * - bad_symbol_single
     - 26.71 dB, three symbols each side of the bad one
     - 26.37 dB, the other symbols
     - +0.35 dB
   * - bad_symbol_pair
     - 26.87 dB, three symbols each side of the bad ones
     - 26.91 dB, the other symbols
     - -0.04 dB

The N = 1024 sampling-clock runs were not measured, because they lose lock
with and without the offset.

.. list-table:: Post-equalizer MER of the short lock runs, ``make lock-mer-ci`` on the merged design
   :header-rows: 1

   * - run
     - measured
     - against
     - difference
   * - sco_1024_p50, sco_1024_m50
     - 25.31 and 25.36 dB over 96 symbols
     - 26.85 and 26.78 dB, same runs without the offset
     - -1.54 and -1.42 dB, known failures
   * - bad_symbol_held_1024_it0
     - 29.90 dB, three symbols each side of the bad one
     - 28.87 dB, the other symbols
     - +1.03 dB
   * - bad_symbol_held_1024_it3
     - 31.26 dB, three symbols each side of the bad one
     - 29.90 dB, the same neighbours without iterations
     - +1.36 dB

Every model comparison of these runs is equal.

Carrier drift tests
-------------------

The runs of ``dv/top/tests_drift.list`` test the common-phase tracking loop
against a carrier offset that changes linearly with time, as a residual
offset after acquisition and a local-oscillator or Doppler change in a turn
would give it. The drift starts at the beginning of the run, on top of the
random fixed offset of the channel, and each run has two antennas, 20 dB,
the static two-path channel, 16QAM and three iterations unless its name
ends in it0. A long frame
(255 data symbols at N = 256, 64 at N = 1024) is followed after a 600-sample
gap by a frame of 3 data symbols. A run passes when both frames are
delivered whole, no header fails, the lock is never lost and every model
comparison is equal, and when the post-equalizer MER of the last quarter of
the long frame is at most 1.0 dB below that of its first quarter. The
margin is the 1.0 dB of the MER target against floating point, with the
first quarter, soon after acquisition, standing for the receiver without
drift. The MER is taken from a probe on the equalized data carriers of the
final pass, against the sent points.

.. list-table::
   :header-rows: 1

   * - test
     - N
     - drift
     - output ready duty
   * - drift_256_1600, drift_256_1600_ready100
     - 256
     - 1.6 kHz/s
     - 70% and 100%
   * - drift_256_20000, drift_256_20000_ready100
     - 256
     - 20 kHz/s
     - 70% and 100%
   * - drift_1024_1600
     - 1024
     - 1.6 kHz/s
     - 70%
   * - drift_1024_20000
     - 1024
     - 20 kHz/s
     - 70%
   * - drift_256_1600_it0, drift_256_20000_it0
     - 256
     - 1.6 and 20 kHz/s, no iterations
     - 70%

``+track_gain=G`` writes TRACK.GAIN before the frames, for diagnosis only.
The N = 256 runs with three iterations lose their long frame to an overrun
cut that has nothing to do with the drift (it is the same with no drift and
with TRACK.GAIN at 80), so drift_256_1600_it0 and drift_256_20000_it0 repeat
them with no iterations to measure the loop at that size.

.. list-table:: Carrier drift runs, MER of the long frame's last quarter against its first
   :header-rows: 1

   * - test
     - TRACK.GAIN 20 (reset)
     - TRACK.GAIN 80
     - result
   * - drift_1024_1600
     - 22.76 to 22.86 dB, +0.10 dB
     - 22.76 to 22.86 dB, +0.10 dB
     - pass
   * - drift_1024_20000
     - 22.45 to 22.33 dB, -0.12 dB
     - 22.46 to 22.45 dB, -0.00 dB
     - pass
   * - drift_256_1600_it0
     - 19.52 to 19.40 dB, -0.12 dB
     - 19.52 to 19.40 dB, -0.12 dB
     - pass
   * - drift_256_20000_it0
     - 21.94 to 21.92 dB, -0.02 dB
     - 21.94 to 21.93 dB, -0.01 dB
     - pass
   * - drift_256_1600, drift_256_20000 and their ready100 runs
     - not measured
     - not measured
     - fail, frame cut by overrun after about 164 to 170 of 255 symbols

Channel estimation tests
------------------------

The runs of ``dv/top/tests_chest.list`` test the pilot estimator's streams
where a symbol's neighbours are not what time interpolation expects. Every
run checks the frame order, the model comparisons and the counters as the
other top-level tests do. The scoreboard counts the wrong bits of every
symbol and those among them at abs(LLR) >= 20.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - chest_static_echo
     - one antenna, N = 256, a static path with a 6-sample echo at
       -11.2 dB, 35 dB, 64QAM, ITERATIONS 1, four or eight frames of five
       data symbols, TIME_INTERP 3 and 2 at guard 1/4 and 2 at guard 1/8
     - every data stream linear (the choices of the model's estimator on
       the design's FFT output, whose estimate beats the stage comparison
       checks), every frame delivered, no bit error
   * - chest_overrun
     - two antennas, N = 256, guard 1/16, 32 dB on the static channel,
       TIME_INTERP 1, a frame of 40 data symbols (16QAM with ITERATIONS 1,
       64QAM with 2 and 3) and one of 3. The output is held for 20 symbol
       periods from the first beat of data symbol 3
     - one closing beat of end status 1, no erasure and no bit error in the
       symbols before it, the second frame delivered whole
   * - chest_zeros_window_end
     - two antennas, N = 256, 64QAM at 30 dB on the static channel,
       TIME_INTERP 1, a frame of 8 data symbols and one of 4. 200 zeros on
       both antennas from sample 245 of data symbol 3's FFT window (its
       start taken G/8 before the useful part), guard 1/4 and 1/16
     - every data symbol erased or without a wrong bit at abs(LLR) >= 20,
       the second frame delivered whole

The guard 1/4 draw of chest_static_echo takes frequency only for data
symbol 5 of its first two frames on the design before the residual level
of the choice, with 5 bit errors. The chest_overrun runs are cut at data
symbol 7, and on the design before cuts reached the pilot estimator
symbols 5 and 6 carried 3 to 28 wrong bits, nearly all at abs(LLR) >= 20.
At guard 1/4 chest_zeros_window_end erases symbol 4 only and sends
symbols 1 to 3 with 73 wrong bits, 8 of them at abs(LLR) >= 20 (a known
failure). The guard 1/8 draw of chest_static_echo and the guard 1/16 run of
chest_zeros_window_end pass on both designs.

Zeros at random places
----------------------

The runs of ``dv/top/tests_zeros.list`` place one span of 200 samples in
each of six frames, at a place drawn from the run's seed anywhere in the
frame's data symbols. The frames are 64QAM at 30 dB on the static channel
with two antennas and TIME_INTERP 1, with 8 data symbols at N = 256 and 6 at
N = 1024, and a clean frame of four data symbols follows them. The span
holds zeros on both antennas, or with ``+noise`` a signal dropout into noise
35 dB below the signal. The channel noise lies 1.25 dB more than the SNR
below the signal's sample power, so a step of the converter input over the
span brings it down to 35 dB.

Every data symbol sent unerased must carry no wrong bit at abs(LLR) >= 20
(``+confident_bound`` raises the limit). Every frame must end by its count
or with the lost-lock closing beat, the clean frame must be delivered whole
without a wrong bit, and the model comparisons and lock counters are
checked as in the other tests.

The limit of 0 follows from the radio model. One LSB of the LLR is half a
nat, so a wrong 64QAM bit at 20 needs the noise along one axis to pass the
decision boundary by a further 2.5 / (a rho), with a = 1/sqrt(42) and rho
the combined SNR. The echo of at most -6 dB puts a carrier at most 7 dB
below the mean, so rho is at least 26 dB even when both antennas share the
notch. The noise then needs 5.5 standard deviations (about 2e-8 per bit),
and at the mean rho of 33 dB it needs 10. A run checks about 6e4 bits at
N = 256 and 1.8e5 at N = 1024, so fewer than 4e-3 such errors are expected
from the noise in a run even if every carrier sat in the notch.

``make zeros-place`` runs the same test on 10 or more seeds (RUNS) for each
of N = 256 at guard 1/4 and 1/16 and N = 1024 at guard 1/16, with zeros and
with noise, and prints every frame that sent a symbol over the limit.

The calibration runs ``mer_llr_cal_*`` of ``dv/top/mer_runs.list`` send
16QAM frames of 30 data symbols at 20 dB over two paths fading at 1.6 kHz,
guard 1/16, at N = 256 and 1024, TIME_INTERP 0 to 2 and 0, 1 and 3
iterations. The scoreboard counts the checked and wrong bits at each
abs(LLR). One LSB of an LLR is half a nat, so calibrated LLRs make a bit at
q wrong with probability 1 / (1 + e^(q/2)). The run sums that probability
over the bits at abs(q) >= 20 to E and fails when more than 4E + 5 of them
are wrong. E stays below 1.5 in every run, so a calibrated receiver passes
with probability above 1 - 1e-6, the slack of 5 allows for errors that come
in clusters, and the factor 4 covers the max-log metric and the rounding.
A run therefore shows gross overconfidence rather than measuring the
calibration. ``make mer-ci`` runs the short versions ``mer_llr_cal_ci_*``
and ``make llr-cal`` the long ones, and each prints the floating-point
receiver's count on the same samples beside its own.

The runs of ``dv/top/tests_gap.list`` are directed cases for a rule that
erases a data symbol with missing samples in its window, 64QAM at 30 dB on a
static single path with two antennas. ``gap_middle_1024`` puts 20 zeros in
the middle of one data symbol's window per frame and expects that symbol
erased and no wrong bit at abs(LLR) >= 20 elsewhere. ``gap_null_256`` puts
antenna 1 30 dB down and cuts antenna 0 for 10 samples inside one window,
and expects that symbol erased. ``gap_weak_1024`` sends a clean signal at
the top gain code, a few dB above the power floor, and
``gap_preamble_step_256`` steps the level down by 20 dB inside a preamble.
Both expect no erasure.

The runs of ``dv/top/tests_quiet.list`` send three frames of four data
symbols, 64QAM or 16QAM at 35 dB on a static single path, each after 10,000
to 12,000 samples of noise alone. The AGC's decay takes the gain code to 63
in the noise, so every frame arrives about 30 dB above the target and clips
until the attack has stepped the gain down. At guard 1/16 and 1/8 the attack
can spoil the seeding window, which the half seed job then replaces. Every
run expects every frame delivered whole with no erasure and no wrong bit
(``+require_all``). The runs cover both builds, TIME_INTERP 1 with three
iterations, 16QAM, guard 1/4 (where the attack ends inside the cyclic
prefix), and N = 512 and 1024. At N = 1024 the attack clips fewer than N/4
samples, so those runs issue no half seed job.

The runs of ``dv/top/tests_quiet_spell.list`` send three frames of 16QAM or
64QAM after spells of 10,000 to 12,000 samples of noise, at -42 dBFS with
every register at reset but FRAME, in both builds at guard 1/16 and 1/8,
and after a search at N = 1024 through a spell twice as long with FRAME
written for N = 256 in its middle. With ``+require_all`` every frame must
be delivered whole, with no erasure, no refusal and no wrong bit.

The runs of ``dv/top/tests_antoff.list`` send six frames of six data
symbols, 16QAM or 64QAM at 35 dB on a static single path per antenna, 0 to
40 samples apart, at N = 256 with guard 1/8 and 1/4. The whole input of
antenna 1 lies 30 dB below antenna 0's from the start, so its gain code
climbs, and it returns to antenna 0's level at one sample drawn from
u + 100 to u + 315 of the fifth frame, u being the first useful sample of
its preamble. The returning antenna clips in the seeding or the signaling
window and is left out of that frame. Every frame must be delivered with
no erasure and no wrong bit, with no FALSE_ALARM and no loss of lock. The
runs ending in ``_it3`` take three iterations.

Results
-------

One run of every line of ``dv/top/tests.list`` with the simulator, on the
design as it stood when this table was written. A run that fails stays in
the list.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - first failure
   * - builds_1_256_16, builds_2_1024_10, builds_2_1024_12,
       builds_2_1024_16, builds_2_256_12, builds_2_512_12
     - pass
     -
   * - e2e_256_g16, e2e_256_qpsk, e2e_256_long, e2e_256_64qam,
       e2e_256_one_ant
     - pass
     -
   * - builds_1_1024_12
     - fail
     - 2 bit errors in 1,400 16QAM bits with one antenna (limit 1e-3)
   * - e2e_256_16qam, e2e_256_g4, e2e_256_one_ant_64qam,
       e2e_256_random_init, builds_1_256_10
     - pass
     -
   * - detect_rate
     - fail (listed in dv/known_failures.txt)
     - 36 to 38 of 40 frames acquired over seeds 151 to 154. Every miss is
       a detection at the right place whose cross-correlation is rejected.
       The burst also holds the end of the previous frame, 20 dB louder
       when that frame's step came late, and the ok test divides the peak
       by the energy of the whole burst
   * - cfg_midframe
     - fail
     - the N = 512 frames after the size write are not delivered
   * - dp_reset_stall
     - fail
     - the held beat stays, the closing beat follows, the clear lasts two
       clocks and the access after it completes, but the frame sent after
       the reset is not delivered
   * - hw_reset_traffic
     - fail
     - the access in the first clock after the reset completes, but only
       one of the two frames after the reset is delivered
   * - cfo_1024_int4, cfo_256_half, cfo_256_edge_pos, cfo_256_edge_neg,
       preamble_seed, preamble_seed_m4, cfg_idle, false_alarm, b2b_frames,
       b2b_frames_iter3, b2b_boundary_stall, hdr_errors, hdr_errors_seed2
     - pass
     -
   * - output_overrun
     - pass
     -

Before the detector picked the run's peak by its power, preamble_seed failed
on one frame of nine (16QAM, L = 1, starting at 21 modulo 128) with 73 bit
errors in 700, where the floating-point receiver makes none on the same
samples. Both gain codes had stepped up by 1 dB inside that frame's
preamble. The same seed failed alike at -2 and 4 spacings, and passed with
time interpolation off or at 0, 1.9, 2.05 and 2.3 spacings. With the
change it passes at -2, 2 and 4 spacings with the same gain steps.

Three more seeds of each passing run above were tried. All pass except
cfo_256_edge_pos with seed 203, which makes 5 bit errors in 3,500 16QAM bits
where the floating-point receiver makes none. The same seed makes 6 errors
with no CFO at all, so the loss is the 16QAM one of the e2e runs and not
the offset's.

In the false_alarm run the cut preamble was logged as a detection and a
failed header, and the negated one as two false alarms. Each was followed
in the log by the detection, the good header and the frame end of the frame
sent after it.

Symbol budget
-------------

The budget tests check that a data symbol's FFT of both antennas and its
four passes (three iterations and the final pass) fit the symbol period of
8 (N + G) clocks at 10 Msps. Their runs are listed in
``dv/top/tests_budget.list``. The measurement uses the specified ports of
three units and no other internal signal. ``dv/top/lgn_budget_probe.sv``
holds three probes, which ``tb_tests_budget.svh`` binds to ``lgn_sequencer``
(``pair_valid``, ``pair_sidx``, ``job_valid``, ``job_ready`` and ``job``), to ``lgn_fft``
(``job_valid``, ``job_ready``, ``job``, ``in_valid``, ``in_ready`` and
``in``, as in the FFT section) and to ``lgn_reestimator`` (``pass_valid``,
``pass_ready``, ``pass`` and ``pass_done``, as in the Pass pipeline
section). For every data symbol they record:

* the FFT input time, from the clock its job is accepted to the clock the
  last input beat of its last antenna block is taken, less the clocks in
  which an early data job's withheld beat waits for its slot (the FFT's
  ``in_ready`` high and ``in_valid`` low after N - 1 beats of the first
  block), because that wait belongs to the previous symbol's passes,
* the lateness of its job, from the clock that presents the pair at window
  start + N + 1 (when the job is due) to the clock the FFT accepts it, plus
  the withheld clocks above,
* the pass time, from the clock its pass 0 is accepted to the clock of the
  ``pass_done`` of its final pass, which includes every wait of a pass on
  the symbol buffer, the estimate stream or the output.

A symbol's occupancy is the sum of the two divided by its symbol period. The
sum counts the two as if they ran one after the other, as the budget of the
architecture does, although the FFT of a later symbol overlaps the passes,
so it is an upper bound. The FFT pipeline's latency is not counted, because
it overlaps the previous symbol's passes. The FFT job and the passes of a
symbol are matched by slot and symbol index, and a final pass without a
matching job fails the test.

Occupancy does not show the loop through the slot: symbol s + 1 runs after
the pilot report of s + 4, whose transform writes into the slot of s, so the
passes of s, the transform and the report walk of s + 4 must fit one symbol
period together (Sequencer, Early data jobs). Jobs that fall behind the
input show as lateness instead. Every budget run therefore also requires
that the seven data symbols before the last of every frame are at most 16
clocks late (symbol 1, which waits for the header, and symbol L, which
waits for its slot by rule, are reported and not judged), and the report
gives the largest lateness and the mean and largest time from one data
symbol's pass 0 to the next one's.

.. list-table::
   :header-rows: 1

   * - run
     - stimulus
     - passes when
   * - budget_N_gG
     - N = 256, 512 and 1024, guard 1/4 (g4), 1/8 (g8) and 1/16 (g16), nine
       runs. Two frames of 24 data symbols back to back after the warm-up
       frame, random constellations, three iterations, 25 dB, the output
       always ready
     - every data carrier of both frames delivered, input ready high from
       the first clock after the hardware reset in which both streams are
       ready, no sample lost by the radio driver, no frame cut, OVERRUN and
       FRAME_CUT 0, bit errors within the limits, counters right, and no
       data symbol above 100% occupancy
   * - b2b_max
     - N = 1024, guard 1/16, three iterations, two antennas, two frames of
       255 data symbols back to back after the warm-up frame, the output
       always ready
     - as budget_N_gG
   * - b2b_max_256, b2b_max_256_one_ant
     - as b2b_max at N = 256, with two antennas and with one
     - as budget_N_gG
   * - b2b_max_stall_output_256, b2b_max_stall_preamble_256
     - as b2b_max_stall_output and b2b_max_stall_preamble at N = 256 (hold
       of 2,176 clocks)
     - as b2b_max_stall_output
   * - b2b_max_stall_output, b2b_max_stall_preamble
     - as b2b_max with 50% random ready duty and one hold of one symbol
       period (8,704 clocks), from the last two beats of the first frame,
       or from half a symbol period before the second frame's preamble
       arrives, so that it spans the preamble
     - as budget_N_gG, except the occupancy limit, because the hold
       stretches the final passes
   * - fading_stats
     - the fading figures of the radio model's self-test
     - as the self-test

.. list-table:: Worst occupancy, ``make test ONLY=top.budget_``
   :header-rows: 1

   * - N
     - guard 1/4
     - guard 1/8
     - guard 1/16
   * - 256
     - 80.2%
     - 87.2%
     - 95.1%
   * - 512
     - 75.1%
     - 83.4%
     - 88.3%
   * - 1024
     - 72.5%
     - 80.6%
     - 85.3%

The worst symbol of every run is one of the last two data symbols of a
frame, whose passes take longer than the others' (5,343 clocks at N = 1024
and guard 1/16 against about 3,300 on average, with an FFT input of 2,085
clocks). The cause was not traced. The mean over the data symbols is 53 to
71%. No data symbol of a run with the output always ready exceeds its
symbol period, and no run loses an input sample, cuts a frame or misses a
carrier. The budget runs took 11 to 48 seconds each and the three b2b_max
runs 62 to 115 seconds each, two at a time on a shared 8-core machine.

Every run passes with the TRACK.GAIN reset value of 20, and passed with the
earlier values of 80 and 320. With a reset value of 1440, a loop gain of 1.5 at N = 1024 with guard 1/16 and more
with the longer guards, the frequency tracking loop oscillated and grew
with its report late, and budget_1024_g4, budget_1024_g8 and the three
b2b_max runs failed on bit errors and erasures from data symbols 17 to 40
on, although no carrier was missing. b2b_max has the same worst occupancy
as budget_1024_g16, 85.3%, over its 512 data symbols.
Constrained-random regression
-----------------------------

The random test draws one scenario per seed from the class
``random_scenario``. Its scalars are drawn by ``randomize()`` once per run,
and the paths, the frames and the impairments are filled in
``post_randomize`` from them.

.. list-table:: Draws
   :header-rows: 1

   * - draw
     - range
   * - N, guard, iterations, time interpolation
     - 256 to N_MAX, 1/4 to 1/16, 0 to 3, on in three runs of four
   * - frames and length
     - 2 to 4 frames (at most 3 at N = 1024), L from 1 to the drawn
       longest (1 to 32, half that at N = 1024, 128 with ``+long``),
       each frame's constellation drawn alone
   * - spacing
     - back to back, or noise gaps of 0 to 2,000 samples
   * - delay profile
     - 1 to 3 paths per antenna, the first at 0 dB and delay 0, the others
       at -3 to -12 dB and delays up to three quarters of the guard
   * - Doppler
     - largest Doppler 0 to 1,600 Hz, in half the runs as Jakes fading of
       every path, in the others as a shift per path drawn within plus and
       minus that, so that the paths beat
   * - sampling clock
     - offset of -50 to +50 ppm over the whole run, none in half the runs.
       The specification gives no range, and this is the range of the lock
       tests
   * - CFO
     - -16 to +16 carrier spacings, the integer search range of the
       Waveform section
   * - SNR and level
     - 10 to 30 dB per antenna, -60 to -40 dBFS at gain code 0
   * - gain steps
     - 0 to 2 steps of 6 to 20 dB of the received signal, alternating in
       sign on each antenna
   * - dropouts and slips
     - 0 to 2 spans of 50 to 400 samples with no signal on one antenna, and
       0 or 1 span of 50 to 400 samples that never reach the input
   * - output backpressure
     - ready duty 50 to 100%, and either no stall, random stalls of 50
       clocks up to one symbol period at least ten periods apart, or one
       stall of a symbol period from the last two beats of a drawn frame,
       while the next frame's preamble arrives

Steps, dropouts and slips land in a frame's data symbols at a drawn place.
Every delivered frame must follow every rule of the Checks section. Frames
hit by a step, a dropout or a slip, and the frame after each, need not be
delivered. Erasures are allowed in runs with a step, a dropout or a slip,
because each can cost lock, and a closing beat in runs with a slip. Every other frame must be delivered,
except in runs with fading below 20 dB, where a fade of both antennas can
take a preamble or a header and the specification gives no detection rate.
The gain freeze is not checked in runs with a slip, because the receiver's
symbol timing then trails the transmitter's record by the slip, nor in runs
below 20 dB, where the receiver's timing can lie anywhere in the guard and
outside the check's tolerance of G/8 + 16 samples (seed 2008 of ``make
random`` placed its updates 74 to 105 samples ahead of the guard starts of
the record, at 14 dB with fading and a 1/4 guard). The header check of
random runs accepts more corrected bits than were flipped, because the
channel can flip header bits.

The specification gives no bit error rate on these channels. The limits of
the Checks section are applied to the frames without impairment of runs at
25 dB or more with no Doppler. In runs at 20 dB or more a frame without
impairment with more than one bit error in five fails the run, because that
rate means the frame was not demodulated at all. 64QAM frames under a
Doppler above 200 Hz are left out of this rule, because the specification
sets no figure for them. Other error rates are printed per frame and not
checked.

The coverage simulator draws other scenarios than the simulator from the
same seed, so the random runs of the coverage set are scenarios of their
own. Its report lists the bins of ``cg_random_run`` and
``cg_random_frame`` among the cover points.

CI runs the seeds of ``dv/top/tests_random.list``. ``make random`` runs
``SEEDS`` more (40 unless given) from ``FIRST_SEED`` (1000), and ``LONG=1``
lengthens the frames. Each run prints its scenario in one line.

Combining
---------

Target 3 is judged by the hard decisions of the output. The bits of every
data carrier of the measured frames are compared with the sent bits (an LLR
of 0 counts as an error), and the bit error rate is read as the SNR at
which Gray-mapped QAM of the frames' constellation gives that rate on a
Gaussian channel. Each axis of an M-point constellation carries L = sqrt(M)
levels a_i with Gray labels g_i, at unit mean symbol power (for 64QAM the
levels are +-1, +-3, +-5 and +-7 over sqrt(42)). With the noise variance per
axis s^2 = 10^(-SNR/10) / 2 and the decision region [l_j, u_j] of level j
bounded by the midpoints to its neighbours::

   BER(SNR) = 1 / (L log2 L) * sum over i, j of
              d(g_i, g_j) * (Q((l_j - a_i) / s) - Q((u_j - a_i) / s))

where d is the number of differing label bits and Q(x) = erfc(x / sqrt(2)) / 2.
The hard-decision SNR is the root of BER(SNR) = measured rate, found by
bisection. A run without a bit error takes one error in all its bits, so its
figure is a lower bound. The reference is ideal maximal-ratio combining: each
active carrier's SNR is the sum of the branch SNRs times the carrier's power
gain abs(H)^2 / sum of path powers, and the reference is the SNR whose rate
is the mean of BER(SNR) over the carriers. On a flat channel it is the sum of
the branch SNRs. On the two-path channel it is 20.88 dB for 20 and 20 dB and
17.97 to 17.98 dB for 20 and 10 dB, because the faded carriers carry most of the
errors. The requirement does not say how the sum is taken on a
frequency-selective channel, so this reading is the testbench's. A run fails
when its hard-decision SNR is more than 0.5 dB below the reference. At a
rate near 1e-3 the figure moves by about 0.15 dB for 35 errors and 0.05 dB
for 400, so the short runs at N = 256 are the coarsest.

The MER is reported beside it. It is taken from the equalizer probe
(``dv/top/lgn_mer_probe.sv``, bound with ``--top lgn_mer_bind`` and
``+mer_log=FILE``), which logs the equalized point x of every data carrier
of every final pass. x / 2048 is the estimate of the sent point on the
waveform's unit-power scale. The log is read at the end of the run, its
frames in delivery order, and each carrier is compared with the point the
transmitter sent. The MER of a set of frames is 10 log10 of the summed power
of the sent points over the summed power of the errors, with no scale
fitted, over every data carrier of every symbol. Its reference averages the
error powers 1 / SNR over the carriers (21.67 and 18.05 dB on the two-path
channel). The warm-up frame is left out of both figures.

The MER of the final pass can overstate the SNR that the hard decisions
see. From the second pass on, a carrier's estimate holds its own
observation through its neighbours' previous estimates, so the equalized
point leans towards the previous decision. In the floating-point receiver
on flat 64QAM frames (``make reest-study``, combining part) the passes read
23.04 dB in MER against 22.08 dB from their bit error rate at 20/20 dB,
while ideal channel knowledge gives 23.02 and 23.04 dB.

``make combining`` runs every combining and deep-null line with six frames
and three seeds, and one-antenna runs of 64QAM at 20 dB at N = 256 and 1024
for the single-branch figure. It prints each run's MER and hard-decision
SNR beside their references.

Results of the random, corner and combining runs
------------------------------------------------

The runs of the first table were made with the simulator after main, with
the re-estimation passes, the loss-of-lock supervisor and the front-end
changes, had been merged into the branch of these tests, together with the
lock tests' branch and the later pilot-estimator and front-end branches.
The combining runs and ``make combining`` were run again on 4495969, after
they had changed to 64QAM and to the judgment by the hard decisions.

.. list-table:: Runs of ``dv/top/tests_random.list``
   :header-rows: 1

   * - runs
     - result
   * - build_traffic, all twelve shipped builds
     - pass
   * - hw_reset_traffic (random start state)
     - pass
   * - reset_hardware
     - pass
   * - reset_datapath
     - pass (it failed before the last front-end merge, whose first gain
       update after the clear was one AGC step from the code held before
       instead of INIT_GAIN)
   * - the eight combining runs
     - fail (listed): the hard decisions lie 0.97 to 1.47 dB below ideal
       combining. The two N = 1024 runs at 20 and 10 dB also lose lock once
       on the static channel. The MER lies 0.05 to 0.86 dB below its
       reference
   * - deep_null_atten, deep_null_off
     - fail (listed): one or two losses of lock while antenna 0 holds.
       Every frame is delivered with every carrier and no erasure, and
       frame B's MER is 20.14 dB
   * - random_1 to random_10
     - pass. Before the estimate-stream fix of the pilot estimator,
       random_1, 4, 8 and 9 ended after a loss of lock in the warm-up
       frame: 11 erased beats left, and then no beat at all

``make random`` on seeds 3000 to 3023, before the estimate-stream fix,
passed 17 runs. The seven others (3001, 3004, 3005, 3008, 3012, 3014 and
3016, at 11 to 29 dB) ended in the same output stop, seed 3014 at 29 dB on
two slowly turning paths inside a 1/4 guard at N = 512, in the warm-up
frame, which holds no impairment. After the fix seeds 3001 to 3007 pass.
Seed 3008 still fails, on a weakness of the testbench: the scoreboard
identifies a frame from the hard bits of its first beats among the sent
frames of the same constellation, and after a slip those bits are spoilt,
so it took frame 1 (L = 7) for frame 3 (L = 6) and reported the beats after
frame 3's last symbol as errors. A frame should rather be identified by the
header registers' frame counter, which was not done.

Before the merge, with pilot-only estimates, every random run and every
reset run passed, and the combined MER was 1.2 to 2.4 dB below ideal
combining. Earlier forms of the scenario class found 64QAM frames at
N = 1024 with half their bits wrong behind good headers, on delays of 26 to
73 samples with frames of one or two symbols, and three failed headers of
four at 30 dB on delays of up to 176 samples in a 1/4 guard. ``make random``
on seeds 2000 to 2023 then passed 22 runs. Seed 2019 (N = 256, guard 1/8,
25 dB, three paths within 21 samples, Doppler shifts up to 417 Hz, +17 ppm)
lost its last frame to a failed header (status 2, root count), with 15
detections and 3 false alarms for five frames sent.

.. list-table:: ``make combining`` on 4495969 (three seeds, six frames of eight 64QAM symbols each)
   :header-rows: 1

   * - run
     - hard decisions, ideal combining
     - hard decisions, measured
     - MER, ideal combining
     - MER, measured
   * - flat, N = 256, 20 and 20 dB
     - 23.01 dB
     - 21.66 to 21.71 dB
     - 23.01 dB
     - 22.81 to 22.93 dB
   * - flat, N = 256, 20 and 10 dB
     - 20.41 dB
     - 18.96 to 19.19 dB
     - 20.41 dB
     - 19.79 to 20.11 dB
   * - two-path, N = 256, 20 and 20 dB
     - 20.88 dB
     - 19.32 to 19.54 dB
     - 21.67 dB
     - 20.80 to 20.99 dB
   * - two-path, N = 256, 20 and 10 dB
     - 17.98 dB
     - 16.50 to 16.76 dB
     - 18.05 dB
     - 17.23 to 17.59 dB
   * - flat, N = 1024, 20 and 20 dB
     - 23.01 dB
     - 21.86 to 22.01 dB
     - 23.01 dB
     - 22.96 to 23.05 dB
   * - flat, N = 1024, 20 and 10 dB
     - 22.81
     - 19.24 to 19.30 dB
     - 20.41 dB
     - 20.13 to 20.16 dB
   * - two-path, N = 1024, 20 and 20 dB
     - 20.25
     - 19.89 to 19.98 dB
     - 21.66 dB
     - 21.38 to 21.48 dB
   * - two-path, N = 1024, 20 and 10 dB
     - 17.97 dB
     - 16.78 to 16.82 dB
     - 18.04 dB
     - 17.52 to 17.57 dB
   * - one antenna, flat, N = 256, 20 dB
     - 20.00 dB
     - 18.66 to 18.92 dB
     - 20.00 dB
     - 19.56 to 19.73 dB
   * - one antenna, flat, N = 1024, 20 dB
     - 20.00 dB
     - 18.87 to 18.93 dB
     - 20.00 dB
     - 19.72 to 19.77 dB
   * - deep null, antenna 1 30 dB down, frame B
     - not judged
     - not judged
     - 20.00 dB (antenna 0 alone)
     - 20.06 to 20.24 dB
   * - deep null, antenna 1 off, frame B
     - not judged
     - not judged
     - 20.00 dB (antenna 0 alone)
     - 20.08 to 20.26 dB

Every one of the 36 runs fails. Target 3 is missed by the hard decisions in
every combining run, by 0.90 to 1.56 dB, and the one-antenna runs lose 1.07
to 1.34 dB against their branch SNR. The misses are spread over carriers and
symbols. Four of the six flat and two-path N = 1024 runs at 20 and 10 dB
also lose lock once (LOCK_LOSS 1), and each deep-null run loses lock once
or twice between frames B and C (known issues). Every frame is delivered and
design and model agree in every run. The whole set took 5.7 minutes with
two simulations at a time.

The cause lies in the estimator and is seen in the floating-point receiver
too, which reads 22.08 to 22.21 dB at 20 and 20 dB and 19.51 to 19.64 dB at
20 and 10 dB by its hard decisions on flat channels. Least-squares pilots
are interpolated and never averaged, so pilots alone lose about 1.1 dB, and
the passes win back only 0.2 to 0.35 dB of it. Averaging over symbols
removes the loss in floating point (Combining on static channels in floating
point, below).

Combining on static channels in floating point
----------------------------------------------

``make combining-study`` builds frequency-domain frames of 64QAM through one
flat path per antenna at the branch SNRs of target 3, and through two
faded paths (the second at -6 dB and 3 samples) at 20 and 20 dB with
Doppler spreads of 30 Hz to 1.6 kHz at 10 Msps. It runs the estimator
candidates on the same samples as ideal channel knowledge and judges each
by the SNR that its bit error rate implies. Frames hold 40 data symbols,
and 8 in two further static cases.

The candidates are:

* the receiver's passes on linear pilot estimates (``float_rx.reestimate``),
  as in the design;
* the same passes with the prior term taken from the pass's input estimate
  instead of the previous pass, which keeps a carrier's own observation out
  of its estimate;
* each carrier's last 8 least-squares pilots averaged (about 32 symbols),
  with and without passes;
* the final estimate of each symbol averaged with those of up to 7
  symbols before it, each turned by the common phase onto the newest, with
  no gate, with a gate on the pilot estimator's residual level (averaging
  where it lies below -10, that is 30 dB under the channel's power), and
  as a running mean with a gate on the estimates themselves.

The running mean is the candidate that a design can hold in one memory.
Each symbol's final estimate h is compared with the mean m turned onto it,
and for every antenna the mean of abs(h - m)^2 over the active carriers is
set against the antenna's noise variance. Where it exceeds 0.27 (1 + 1/k)
times the noise, k being the number of symbols in the mean, the mean
restarts at h. Otherwise k grows up to 8 and m moves towards h by 1/k. A
static channel gives about 0.19 (1 + 1/k). The mean restarts with every
frame.

.. list-table:: Hard-decision SNR in dB, ``make combining-study``
   :header-rows: 1

   * - channel
     - ideal channel knowledge
     - the receiver's passes
     - pilots averaged over 8
     - final estimates, mean of 8
     - mean of 8 where the residual level is low
     - running mean, restarted on a change
   * - flat, N = 256, 20 and 20 dB (sum 23.01)
     - 23.09
     - 22.19
     - 22.58
     - 22.85
     - 22.75
     - 22.82
   * - flat, N = 256, 20 and 10 dB (sum 20.41)
     - 20.42
     - 19.62
     - 19.86
     - 20.16
     - 19.82
     - 20.12
   * - flat, N = 256, 20 dB, one antenna
     - 20.06
     - 19.29
     - 19.62
     - 19.83
     - 19.74
     - 19.84
   * - flat, N = 1024, 20 and 20 dB
     - 23.02
     - 22.14
     - 22.64
     - 22.78
     - 22.72
     - 22.81
   * - flat, N = 1024, 20 and 10 dB
     - 20.44
     - 19.64
     - 20.03
     - 20.20
     - 19.87
     - 20.25
   * - flat, N = 1024, 20 dB, one antenna
     - 20.00
     - 19.25
     - 19.65
     - 19.78
     - 19.74
     - 19.79
   * - flat, N = 256, 20 and 20 dB, L = 8
     - 22.94
     - 22.03
     - 22.22
     - 22.65
     - 22.38
     - 22.56
   * - flat, N = 256, 20 and 10 dB, L = 8
     - 20.45
     - 19.48
     - 19.56
     - 20.01
     - 19.61
     - 19.87
   * - faded, N = 256, 30 Hz
     - 19.10
     - 18.55
     - 18.58
     - 18.82
     - 18.69
     - 18.76
   * - faded, N = 256, 100 Hz
     - 21.88
     - 21.17
     - 19.53
     - 21.35
     - 21.26
     - 21.41
   * - faded, N = 256, 500 Hz
     - 19.65
     - 19.12
     - 12.60
     - 16.69
     - 18.68
     - 19.17
   * - faded, N = 256, 1.6 kHz
     - 19.30
     - 18.34
     - 5.40
     - 9.55
     - 18.37
     - 18.37
   * - faded, N = 1024, 30 Hz
     - 17.78
     - 17.32
     - 16.17
     - 17.28
     - 17.35
     - 17.42
   * - faded, N = 1024, 100 Hz
     - 19.49
     - 18.94
     - 11.76
     - 16.51
     - 18.94
     - 18.97
   * - faded, N = 1024, 500 Hz
     - 18.66
     - 17.31
     - 4.78
     - 9.31
     - 17.33
     - 17.33

The running mean meets target 3 in floating point on every static channel
with frames of 40 symbols: 22.81 and 22.82 dB for 20 and 20 dB, 20.12 and
20.25 dB for 20 and 10 dB, and 19.79 and 19.84 dB for one antenna, each
within 0.3 dB of ideal channel knowledge. In frames of 8 symbols it reaches
22.56 dB (20 and 20 dB) and 19.87 dB (20 and 10 dB), the latter 0.04 dB
short, because each frame starts the mean afresh. On the faded channels it
is never below the receiver's passes. It gains 0.21 and 0.24 dB at 30 and
100 Hz at N = 256, 0.10 dB at 30 Hz at N = 1024 and 0.02 to 0.05 dB on the
faster channels, where it restarts on most symbols. The faded frames come from a sum of 8 rays per path, not
from the radio model.

The other candidates fall short. Averaged pilots reach 22.58 to 22.64 dB
and 19.86 to 20.03 dB without passes, and the passes then lose part of it
again, since their prior weight takes the averaged estimate for a single
pilot. On faded channels they cost up to 13 dB. The residual level of the
pilot estimator is too coarse a gate: on static channels at 20 and 10 dB
it lets only 38 to 43% of the symbols average, because the level is
measured on the antenna of more received power, which is the noisier one
when the path gains are equal, and at 500 Hz it still averages where it
should not (0.44 dB lost at N = 256). Taking the prior term from the pass's
input brings the MER down to the hard decisions (22.25 against 23.00 dB at
N = 256 and 20 and 20 dB) and leaves the hard decisions where they were
(22.21 against 22.19 dB). The carrier's own observation in the prior thus
explains why the MER overstates the hard decisions, and not the loss.

In the design the running mean needs:

* one more memory of N_MAX words of the channel-estimate word (2 x 32 + 6
  bits with two antennas, 32 + 6 with one), 71,680 bits at N_MAX = 1024,
  with a read and a write port, since the final pass reads the mean of
  carrier c while it writes that of an earlier carrier;
* in the last non-final pass, which writes h, a read of the mean and per
  antenna the sums A = sum conj(m) h, B = sum abs(h)^2 and C = sum abs(m)^2.
  With p the unit phasor of A summed over the antennas, the change of an
  antenna is B + C - 2 Re(conj(p) A), so the gate needs no extra pass;
* between that pass and the final pass, p and the comparison of each
  antenna's change with 0.27 (1 + 1/k) K times its noise variance, a few
  tens of clocks in the gap where the next pass's noise variance is already
  being set;
* in the final pass, per carrier and antenna, the mean turned by the phasor
  (one complex multiplication), the step (h - m) / k from a table of 1/k
  for k up to 8, the equalization with the new mean and its write-back, in
  the pass's one carrier per clock, so no extra clock per carrier;
* the exponent of the mean aligned with that of h before they are added,
  and k and the restart kept per frame in the pass control.

Carrying the mean over from one frame to the next, where the first
symbol's estimate passes the gate, would lift the short frames as well.
None of this is in the design, and the pass noise variance of the final
pass would still describe h, not the mean, which changes the LLR scale but
not the hard decisions.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - cover point
     - where
   * - each constellation crossed with frame start and with tlast
     - ``cg_beat`` on every accepted beat
   * - erasure flag, and each end status (normal, overrun, flush)
     - ``cg_beat``
   * - a stalled beat accepted later
     - ``c_stalled_beat``
   * - the last beat of a frame stalled for 200 clocks
     - ``c_frame_end_stalled``
   * - a closing beat
     - ``c_closing_beat``
   * - a gain update on each antenna
     - ``c_gain_update_0``, ``c_gain_update_1``
   * - each size, guard, iteration count, path count, Doppler band,
       fading or shifts, clock offset sign, CFO band, SNR band, step,
       dropout and slip count, ready duty band, stall kind and spacing of a
       random run, and size crossed with guard and with iterations, Doppler
       crossed with paths and with fading
     - ``cg_random_run`` of ``tb_top``, once per random run
   * - each constellation crossed with each length band (1, 2 to 8, 9 to
       32, 33 to 255), and frames with and without impairment
     - ``cg_random_frame`` of ``tb_top``, once per frame of a random run

Status of the reference models
------------------------------

The top-level checks above need no bit-accurate model. The bit-accurate
transaction model of the receiver is being built from the end of the chain.
It holds the combiner, equalizer and demapper of the Pass pipeline section
(``dv/model/lgn_pass_model.cc``), for one carrier at a time, with every
rounding and saturation step as specified. Its self-test runs at the start
of every test. On flat channels with noise variances 0.01 and 0.1 it gives a
combined MER of 20.40 to 20.44 dB against a sum of branch SNRs of 20.41 dB,
it returns the sent bits and expected symbols for clean points of every
constellation, an empty antenna with a small noise variance leaves the other
antenna's result intact, and it marks a deep fade unreliable. The header decoder of the Header decoder section is modelled as well
(``dv/model/lgn_header_model.cc``): copy combining and decision, syndromes,
the simplified inversionless Berlekamp-Massey steps with their overflow
test, the Chien search over the unshortened positions, and the checks in
their order. Its self-test encodes random headers at every length, flips 0
to 9 bits, and expects a good header with the flips corrected up to 8, no
good header at 9, and an echo failure under a wrong guard. The hdr_errors
test compares its outcome for each sent codeword with the header events of
the receiver. Both are now parts of the receiver model below, which compares
them with the receiver's output in every top-level test.

Registers against the model
---------------------------

Every part of the receiver model puts the counter increments, event log
entries and lock state changes it predicts into one collector
(``lgn::predictions()`` in ``dv/model/lgn_rx_control.h``), each with the
clock of its strobe in the clock count of the stage probes. The register
check (``dv/model/lgn_rx_regs.cc``) records every transfer at the APB port,
every change of ``irq`` and every transferred beat with ``m_axis_tlast``,
and compares them with the collector at the end of each run, that is at the
next hardware reset and at the end of the test. The parts may therefore
predict a cause some clocks after it happened. A transfer acts in its first
access clock, the clock before the one that completes it.

.. list-table:: Register values compared with the model
   :header-rows: 1

   * - read or pin
     - expected value
   * - COUNTER, each of the twelve
     - the increments whose strobe lies at least the counter's latency of
       the Counter strobes table before the read, less those that a
       CONTROL.CNT_CLEAR write replaced
   * - EVENT
     - the next entry of the modelled log, or code 15 and detail 0 when it is
       empty
   * - EVENT_TIME
     - the time stamp of the entry last read from EVENT
   * - EVENT_STATUS
     - the modelled log's fill level and OVERFLOW
   * - STATUS.LOCK_STATE, STATUS.CFG_ERROR
     - the predicted lock state and configuration error in the read's first
       access clock
   * - IRQ_STATUS
     - the modelled status bits, bits 9:0
   * - ``irq``
     - every clock from the end of the hardware reset

The modelled log follows the Event log and interrupt section of the
interface document. An event is raised in the clock after its strobe into
the pending flag of its source, and an event raised while one of the same
source waits is merged into it. In every clock the first waiting source in
the specified order is handed over and logged in the next clock, stamped
with TIME, which reads 0 three clocks after the last clock that samples
``rst_n`` low. A datapath reset drops no waiting event, but the strobes of
the sequencer, the header decoder and the pilot reports in its two clear
clocks are neither logged nor counted, and skew errors and the
configuration error are taken in every clock. An entry
logged into a full log drops the oldest entry and sets OVERFLOW, so an entry
that the model predicts and the log dropped is never read. A read in the
clock in which an entry is logged does not see it. IRQ_STATUS takes the bit
of each logged entry in the next clock and loses the bits written 1 at the
end of the write's first access clock, and ``irq`` follows IRQ_STATUS and
IRQ_ENABLE one clock later.

At the end of every test the testbench reads the twelve counters, STATUS,
IRQ_STATUS and EVENT_STATUS, then EVENT until it returns code 15, and
EVENT_TIME after every EVENT read that returns an entry (the register access
class does this for every test). Counter and event reads made by a test in
mid-run are compared in the same way. Each test prints one line with the
reads compared and the mismatches of each kind, and one with the events
predicted, merged, raised in a datapath reset's clear by a unit it clears and
dropped by the full log.

.. list-table:: Sources of the predictions
   :header-rows: 1

   * - prediction
     - model part
   * - DETECT, FALSE_ALARM, OVERRUN, FRAME_CUT and ERASED counters; DETECT,
       FALSE_ALARM, FRAME_END, FRAME_CUT and CFG_ERROR events;
       STATUS.CFG_ERROR; datapath reset clear clocks
     - sequencer model
   * - HDR_OK, HDR_FAIL and LLR_SAT counters, header result events
     - back end model (header decoder and output beats)
   * - LOCK_LOSS counter, LOCK_LOSS and RELOCK events, lock state
     - lock supervisor model
   * - SKEW counter and event
     - front end model (input pairing)
   * - FFT_SAT counter
     - FFT model
   * - FRAME_OUT counter
     - the port, one count per transferred beat with ``m_axis_tlast``

The clock of each output transfer depends on the backpressure of the
receiving side, so FRAME_OUT is counted from the port, and the beat itself is
compared with the model's beat by the scoreboard. The resets, CNT_CLEAR,
IRQ_ENABLE and the W1C writes are taken from the port as well.

A difference fails the test. The check replaces the earlier end-of-test
comparison of five counters and of the header results in the log. Its
self-test runs at the start of every test on a made-up run with known
answers: events raised in one clock, merged, overtaken in the specified order
and kept across a datapath reset, seventeen entries into the log, the counter
latencies of 3 and 4 clocks around a CNT_CLEAR write, and ``irq``. It must
find no mismatch there, and exactly one when one read value is spoiled.

The runs regs_traffic (N = 256, two antennas) and regs_traffic_1024 (one
antenna) of ``dv/top/tests_regs.list`` send frames with every interrupt
enabled, while a process writes CONTROL.CNT_CLEAR, reads counters, STATUS,
IRQ_STATUS and EVENT_STATUS, and clears IRQ_STATUS bits and OVERFLOW at
random clocks. EVENT is read only at the end, so the log overflows.

The run skew_clear of the same list stops antenna 1 while antenna 0 runs
on, so a skew error and its flush follow every ninth sample of antenna 0.
After each clear a datapath reset is written at an offset that grows by one
clock per round over 96 rounds, which places some skew errors in the clear
clocks of a datapath reset. The run requires every skew error counted by
SKEW to be logged as a SKEW event.

Every top-level test was run with ``make test`` (two at a time) on the model
branches merged together, with every part predicting its counters and
events, before they entered the main line. The figures below are the sums of
the register check's summary lines over the 140 runs.

.. list-table:: Results of the register check
   :header-rows: 1

   * - values
     - compared
     - differ
   * - counter reads
     - 3,869
     - 25
   * - EVENT reads, with EVENT_TIME after each entry
     - 16,397 and 2,133
     - 71
   * - EVENT_STATUS and STATUS.CFG_ERROR reads
     - 636
     - 0
   * - STATUS.LOCK_STATE reads
     - 341
     - 0
   * - IRQ_STATUS reads
     - 326
     - 0
   * - clocks of ``irq``
     - 52.3 million
     - 0

Of 2,237 predicted events, 108 were dropped by a full log and none lacked a
clock. The differences lie in five runs, and each follows from a difference
that the run reports upstream. In acq_detect_256, acq_detect_1024 and
detect_rate the model decodes some headers with another result than the
design, so the header counters and entries differ, and in random_1 and
acq_random_512 LLR_SAT differs where the output beats differ. The coverage
run of cfg_midframe, which overflows the log under Verilator, agrees on all
23 counter reads and 17 EVENT reads.

Stage probes
------------

``dv/top/lgn_stage_probe.sv`` binds observers into the receiver at its unit
boundaries: one into the top level and one each into the preamble detector,
the NCO, the FFT, the pass pipeline, the sequencer and the lock supervisor. They only read, so the design is the
same with and without them. Each observation is an event of one stream,
passed through DPI-C to the sink ``dv/model/lgn_stage_sink.cc``. The file is
in ``dv/top/tb.f`` and its binds are made in the compilation unit, so every
top-level simulation has the probes. At the start of every run they check
that the sink's list of streams matches their own, and the run fails with
``$error`` when it does not.

With ``+stage_log=PREFIX`` the sink writes one file per stream,
``PREFIX.STREAM.log``, for example ``run.fft_out.log``. Its first line starts
with ``#`` and names the columns. Every other line is one event: the clock
count (rising edges since the start of the run, the first being 1), the
number of sample pairs the radio model had made by then, and the stream's
fields in decimal. Signed quantities are written with their sign, unsigned
ones as non-negative numbers. The radio count is given for orientation only,
because the latency from the radio model to the receiver's input is not
fixed. Events are aligned with the model by their sample index, symbol and
carrier.

A model in ``dv/model`` takes the events in the same simulation by
registering a callback with ``lgn_stage::subscribe()`` (declared in
``lgn_stage_sink.h``). The callback receives every event in simulation
order, in the clock it is written, as a ``lgn_stage::Event`` with the
stream, the clock count, the radio count and the fields in the order below.
``lgn_stage::field_index()`` gives a field's position from its name. Events
of different streams in the same clock come in no defined order.

The probes are idle unless a log prefix is given or a callback is
registered. They ask the sink at the start of the run, when the receiver's
reset ends and every 256 clocks after that. A testbench that registers a
callback once the run has started and needs its events from the next clock
on calls ``lgn_stage_pkg::refresh()``. Idle probes call the sink once
every 256 clocks and writes nothing. No event is written while the
synchronized reset is asserted. Events from the clocks before the first
reset show the receiver's start state and carry no meaning.

In every stream an event is written in the clock in which its strobe or
handshake is sampled high, with the values presented in that clock. The
exceptions are the NCO register changes of the freq stream, which are
written in the clock after the change with the new values, and the FFT input
samples, which are written when they enter the first butterfly stage. In a
one-antenna build the fields of antenna 1 are 0.

.. list-table:: Front end and acquisition
   :header-rows: 1

   * - stream
     - written
     - fields
   * - gain
     - in each update clock of an antenna's AGC (``gain_update`` high)
     - ``ant``, ``code`` (the new gain code), ``sidx`` (the index of the
       last sample pair presented in or before the update clock, -1 before
       the first)
   * - pair
     - when a sample pair is presented to the AGC and the sample buffer
     - ``sidx`` (the pair's sample index), then ``re``, ``im`` and ``tag``
       of antenna 0 and of antenna 1 (``re0`` to ``tag1``). The samples are
       the raw input, IN_W bits sign-extended, and the tag is the gain code
       the pair is written with
   * - metric
     - when the detector's metric of a sample is presented
     - ``sidx`` (the sample index n), ``p_re`` and ``p_im`` (P of the Running
       sums section), ``above`` (the detection condition holds), ``full``
       (the metric is valid, from sample N - 1 after a restart), ``blank``
       (the sample is marked as blanked)
   * - plateau
     - in the clock of the metric of a run's ending sample, when the run
       gives a detection
     - ``start`` (the run's first sample index), ``length`` (its saturating
       length), ``used`` (the length that places the centre, at most 5N/4),
       ``peak_re`` and ``peak_im`` (P at the run's peak, the value S_re,
       S_im of the Fractional CFO section)
   * - detect
     - at each operation of the detection FIFO
     - ``op``, ``position`` (the coarse position), ``frac_cfo`` (signed, +pi
       = 2^15). The operations are 0 for a detection entering the FIFO, 1
       for a detection dropped at a full FIFO, 2 for a detection taken by
       the sequencer and 3 for a flush, written when ``clear`` rises, with
       position and ``frac_cfo`` 0
   * - int_cfo
     - when the integer search finishes
     - ``slot`` and ``log2n`` of the search request, ``ok``, ``offset`` (m,
       in carrier spacings, signed)
   * - xcorr
     - when the cross-correlator accepts a request (``op`` 0) and when it
       responds (``op`` 1)
     - ``op``, ``position`` (the coarse position in a request, the refined
       position in a response), ``log2n`` (of the request), ``ok`` (1 when
       the candidate is accepted), ``offset`` (the first path's offset from
       the coarse position in samples, signed)
   * - nco
     - when the first beat of each burst reaches the NCO's phase stage
     - ``sidx`` (the burst's first sample index), ``ant``, ``dest`` (0 for
       the FFT, 1 for the cross-correlator), ``phase`` (phase(n) of the first
       beat, unsigned, 2^32 a full turn), ``freq`` (the F that the burst
       advances by, signed), ``anchor_sidx`` and ``anchor_phase`` (the
       anchor the first beat's phase was computed from)
   * - freq
     - in the clock after each change of the frequency word, and when a
       pilot report enters the tracking loop
     - ``op``, ``freq`` (F), ``anchor_sidx``, ``anchor_phase``, ``delta``
       (the change of F, D for a tracking correction), ``error`` (the report's
       ``cpe`` for ``op`` 4, else 0). The operations are 0 clear, 1 set from a
       detection, 2 integer update, 3 tracking correction applied and 4 a
       report with ``bad`` low taken while tracking is enabled, written in
       the report's clock with F and the anchor as they stand
   * - search
     - in the first clock that shows a new search size at the detector and
       the sample buffer, and when the receiver's reset ends
     - ``log2n`` (the size in use), ``sidx`` as in gain
   * - lock
     - in the first clock that shows a new lock state
     - ``state``, ``previous`` (0 searching, 1 header, 2 locked, 3
       holdover), ``sidx`` as in gain

.. list-table:: FFT, symbol buffer and pass pipeline
   :header-rows: 1

   * - stream
     - written
     - fields
   * - job
     - when the FFT accepts a job
     - ``slot``, ``kind``, ``sym``, ``start`` (the sample index of the
       window's first sample), ``shift`` (the cumulative window shift,
       signed), then the frame context: ``log2n``, ``guard``, ``const``,
       ``num_data``, ``parity``
   * - fft_in
     - when a compensated sample enters the first butterfly stage, one
       event per sample and antenna
     - ``slot``, ``sym`` and ``kind`` (0 preamble, 1 signaling, 2 data) of
       the job, ``ant``, ``index`` (n = 0 to N - 1 in the block, in time
       order), ``sidx`` (the sample index read, job start + n), ``re`` and
       ``im`` (y of the Gain compensation section), ``exponent`` (the
       block exponent E), ``sat`` (1 when the compensation clamped), then
       the beat as the FFT took it: ``raw_re``, ``raw_im`` (the derotated
       sample x) and ``tag`` (its gain code g)
   * - fft_out
     - each output beat
     - ``slot``, ``sym``, ``kind``, ``ant``, ``bin`` (the natural bin index,
       beats come in bit-reversed order), ``re``, ``im``, ``exponent`` (E),
       ``first`` and ``last`` of the block, then from the job: ``shift``
       (the cumulative window shift, signed), ``log2n``, ``guard``,
       ``num_data`` and ``parity``
   * - fft_done
     - each job completion
     - ``slot``, ``exp0``, ``exp1`` (the block exponents), ``sat``
   * - slot
     - each allocation write of a slot descriptor
     - ``slot``, ``kind``, ``sym``, ``pilot_phase``, ``exp0``, ``exp1``,
       ``shift`` (the cumulative window shift, signed), ``nvar0``,
       ``nvar1``, ``bad``, then the frame context: ``log2n``, ``guard``,
       ``const``, ``num_data``, ``parity``. The exponents, noise variances
       and bad flag are overwritten later from the fft_done and pilot
       events of the same slot
   * - pass
     - when the pass pipeline accepts a pass request
     - ``slot``, ``pass``, ``final``, ``erase``, ``kind``, ``sym``,
       ``frame_start``, ``frame_end``, ``log2n``, ``const``
   * - pilot
     - each per-symbol pilot report
     - ``slot``, ``sym``, ``bad``, ``jump``, ``cpe`` (+pi = 2^15), ``slope``
       (same unit), ``snr`` (1/256 dB), ``nvar0``, ``nvar1``
   * - chest
     - when a carrier's channel estimate and its symbol-buffer value enter
       the combiner, once per carrier and pass, in carrier order
     - ``slot``, ``sym``, ``pass``, ``final``, ``carrier`` (0 to 3N/4),
       ``pilot``, ``exponent`` (e_h), ``h0_re``, ``h0_im``, ``h1_re``,
       ``h1_im`` (h_a), ``y0_re``, ``y0_im``, ``y1_re``, ``y1_im`` (y_a),
       ``y_exp0``, ``y_exp1`` (e_y,a). In pass 0 the estimate is the pilot
       estimator's stream, in later passes the re-estimated one
   * - chest_req
     - when the pilot estimator accepts an estimate request (pass 0 of a
       signaling or data symbol)
     - ``slot``, ``sym``, ``time_interp`` (the register field in that
       clock), ``num_data`` and ``shift`` of the descriptor sent with the
       request (L, or the last transformed symbol of a cut frame, and the
       cumulative window shift)
   * - window
     - each window move request of the pilot estimator
     - ``later`` (1 later, 0 earlier), ``slot`` and ``sym`` of the last
       pilot report before it
   * - pass_out
     - when a beat of a data symbol's final pass enters the pass pipeline's
       two-entry output FIFO (the clock of the LLR_SAT strobe's cause)
     - ``slot``, ``sym``, ``carrier``, ``saturated`` (an LLR lane was
       clipped in the demapper)

.. list-table:: Sequencer, lock supervisor and register block
   :header-rows: 1

   * - stream
     - written
     - fields
   * - seq
     - in the clock of each of the sequencer's strobes and inputs below
     - ``op``, ``position``, ``period``, ``early``, ``status``, ``sym``,
       ``slot``, ``good``, ``const``, ``num_data``, ``open``, then ``sidx``
       as in gain. Fields an operation does not name are 0
   * - supervisor
     - in the clock in which the lock supervisor decides a loss of lock, a
       relock or the end of a transmission (``op`` 0 to 2), and in the first
       clock in which lock is held or the missed-frame watch starts or stops
       (``op`` 3 to 5)
     - ``op``, ``cause`` (bits of the causes of a loss, below), ``state``
       (the lock state in that clock), ``bad_run`` and ``good_run`` (the
       counts of the Quality mark runs section of the sequencer document, as
       they stand in that clock), ``sidx`` as in gain
   * - event
     - in the clock in which an entry is logged (two clocks after its strobe
       when no other event waits), whose TIME is the entry's time stamp
     - ``code``, ``detail``
   * - count
     - in the clock in which the register block takes a counter increment,
       one event per counter; reads show it from the second clock after
     - ``index`` (the COUNTER index)

.. list-table:: Operations of the seq stream
   :header-rows: 1

   * - op
     - strobe or input
     - fields
   * - 0
     - candidate passed (DETECT event)
     - ``position`` (coarse position), ``period`` (N + G of the candidate),
       ``early`` (the slipped-timeline flag)
   * - 1
     - false alarm
     - ``early`` (1 for a candidate rejected as early)
   * - 2
     - header result at the sequencer and the lock supervisor
     - ``good``, ``status`` (header status), ``const``, ``num_data`` (L)
   * - 3
     - frame end (FRAME_END event)
     - ``position`` (the frame's end by its count), ``period``, ``sym`` (L)
   * - 4
     - overrun cut
     - ``status`` (1), ``sym`` (the symbol the frame is cut at)
   * - 5
     - holdover ending cut
     - ``status`` (3), ``sym`` (the symbol the frame is cut at),
       ``position`` (the held detection's position)
   * - 6
     - overrun report of the sample buffer
     - ``sym`` (the sequencer's next data symbol)
   * - 7
     - the pass pipeline reports a pass done
     - ``slot``
   * - 8
     - close request to the output
     - ``status`` (end status), ``open`` (the output reports a frame open,
       from the clock after its first beat is taken; no close is requested
       in a clock in which a beat is taken)
   * - 9
     - close done from the output
     -
   * - 10
     - the output takes a symbol's last data carrier
     -
   * - 11
     - first clock of a datapath reset's clear
     -
   * - 12
     - a detection taken in holdover as the next candidate
     - ``position``, ``sym`` (the sequencer's next data symbol)
   * - 13
     - first clock in which an early candidate is held for the last frame's
       last mark
     - ``early`` (1)

The ``cause`` bits of a loss of lock are 1 for a bad run, 2 for a phase
jump, 4 for a failed header, 8 for an input power drop, 16 for a slipped
timeline, 32 for a missed frame and 64 for a bad mark after a locked frame's
timeline. More than one can be set in one clock. The supervisor stream's
operations are 0 loss of lock, 1 relock, 2 end of a transmission (lock
released without an event), 3 lock held, 4 watch started and 5 watch
stopped.

Receiver model and scoreboard
-----------------------------

The receiver model (``dv/model/lgn_rx_model.cc``, class ``lgn::RxModel``) is
compiled into every top-level simulation and predicts every beat of the
output stream. It holds the four symbol-buffer slots and their descriptors,
runs every pass of each symbol through the pass model (combiner, equalizer,
demapper and re-estimation, ``iterations`` + 1 passes, one final pass for an
erased symbol), decodes the signaling symbol's soft values with the
header model, and builds the beats of each data symbol from the decoded
header: the LLRs and CSI of the final pass, the symbol and carrier, the
header's constellation, the frame start on carrier 1 of symbol 1, the
erasure flag from the erase flag of the symbol's first pass in the
sequencer model (its own bad mark, the successor check or the tail check),
and ``m_axis_tlast`` on carrier
K - 2 of symbol L. A frame whose header the model fails sends no beat. The
data symbols after a good header are counted 1, 2 and on by the model, and
each is demapped with the model's symbol index (for its pilot phase) and the
model's constellation. The slot descriptors and the pass count of each
symbol come from the sequencer model below. The symbol index and frame
context of each data symbol's descriptor are compared with the model's own
count and header, and a difference fails the test.

The scoreboard hands every transferred output beat to the model, which
compares each field exactly with the next beat it predicts. A beat that
leaves before the model has computed it waits until it has, so the order of
the probes and the port within a clock does not matter. A beat that the
model did not predict, a predicted beat that the receiver skipped, and a
predicted beat still waiting at the end of the test each count as one
mismatch, and the comparison goes on from the next beat that both agree on.
A closing beat must be the next data carrier after the last beat of its
frame, with ``m_axis_tlast``, the erasure flag, LLRs 0, CSI 0 and the
frame's constellation. For end status 1 and 3 the last beat before it must
end a symbol, the model must have no beat of the frame left, and the status
must be the one of the sequencer model's cut. Every test prints one line
with the beats compared and the mismatches, and a mismatch fails the test.
The beat-sequence, header, hard-decision and MER checks of the testbench run
beside it.

The header checker compares the header registers that it reads after each
frame start with the header the model decoded with the same frame count:
status, corrected bits, constellation, L, FFT code, guard and every
information bit. The model puts its header results (HDR_OK and HDR_FAIL,
counters and events), LLR_SAT (in the clock in which the stage probe
pass_out shows the beat entering the pass pipeline's output FIFO) and
everything the sequencer model predicts into the collector
``lgn::predictions()``, from which the register checks
compare the counters and the event log. The re-estimate that each later
pass takes is compared carrier by carrier with the model's, which places a
departure in the pass pipeline before it reaches the output.

Sequencer model
~~~~~~~~~~~~~~~

The sequencer model (``dv/model/lgn_rx_seq.cc``, class
``lgn::RxSequencer``) is written from the Sequencer section and the Output
order, Loss of lock and holdover and Resets sections of the interface. It
holds the configuration in use, the detection queue as the sequencer sees
it, the acquisition steps, the frame context with its parity, the frame
timeline with the window shift and the frame's end by its count, the four
slots, the pass queue, the closing requests, the tracking enable and the AGC
gate. It runs in every top-level test on the stage probe callbacks and on the
register writes at the APB port (in their first access clock). Its
detections come from the front end model, which forms each one some 35
clocks before it reaches the queue. A detection enters the queue in the
clock in which the Preamble detector document places its FIFO entry (23
clocks after the ending sample's metric) and is dropped when the queue
already holds four. The outcome of the integer search is the front end
model's search over the chained FFT model's preamble block, and the outcome
and refined position of the cross-correlation are the front end model's
correlation of the request. With ``+no_front_model``, which leaves the front
end model out, the three come from the probes detect, int_cfo and xcorr
instead. A flush starts with a CONTROL.DP_RESET write at the port or with a
skew error of the front end model, in the clock the error is reported. The
quality marks and window moves come from the chained pilot estimator of the
stage comparison, and the header from the receiver model's header decoder.

Each decision of the design is compared with the model's next one when the
design makes it, and a difference fails the test. The model gives the
content of each decision. Its clock is the design's where the specification
leaves it to timing, and the model then checks that the decision was allowed
in that clock.

.. list-table:: Sequencer decisions compared
   :header-rows: 1

   * - decision (probe)
     - model value
     - checked in the design's clock
   * - detection entering the queue (detect, op 0 and 1)
     - clock, position and ``frac_cfo`` of the front end model's detection,
       and whether the queue was full
     -
   * - integer search result (int_cfo)
     - the preamble slot, log2 N, ``ok`` and, when accepted, the offset
     -
   * - cross-correlation result (xcorr, op 1)
     - ``ok`` and, when accepted, the refined position
     -
   * - detection taken (detect, op 2)
     - position and ``frac_cfo`` of the head of the queue, then stale or
       taken as the candidate by the rules of each state
     - a detection that is not stale is taken only when the timeline is idle,
       or in holdover when it can end the frame
   * - FFT job (job)
     - slot in turn, kind, symbol, window start, cumulative window shift,
       frame context (log2 N, guard, constellation, L, parity)
     - pair start + N + 1 has been presented, the slot counts as free in the
       clock before, a preamble job has no job outstanding and no queued
       symbol of its parity, a data job in a holdover ending ends before the
       detection. After a cross-correlation whose offset lies outside 0 to
       G the next job is the seed job (preamble kind, window at p - G/8),
       and the signaling job is accepted no earlier than three clocks after
       the seed job's completion
   * - slot descriptor (slot)
     - every field, written with the job
     -
   * - pass request (pass)
     - slot, pass, final, erase, kind, symbol, frame start and end, log2 N,
       constellation, and the ITERATIONS read in the clock before the first
       pass. A symbol runs as erased for its own bad mark, for a bad report
       of s + 1 with SNR at or above SNR_LOW whose slope differs from that
       of s by more than PHASE_JUMP, or, the last data symbol, for the tail
       verdict
     - the symbol is at the head of the pass queue, transformed and
       reported, the report of symbol min(s + 1, L) is in, and with
       TIME_INTERP not 0 that of min(s + 3, L) (the last transformed symbol for a
       cut frame). The last data symbol of a frame that was not cut, with a
       good mark, is not decided while the lock supervisor model's tail wait
       is high. A first pass is
       accepted no earlier than the clock after max(d, r, a, h) + 2 and
       f + 3 (FFT done, own report, report ahead, good header, previous
       head's final pass done)
   * - estimate request (chest_req)
     - slot, symbol, L or the last transformed symbol of a cut frame, window
       shift, TIME_INTERP in that clock
     -
   * - header result (seq, op 2)
     - good, status, constellation and L of the model's header
     -
   * - strobes (seq, ops 0, 1, 3, 4, 5 and 12)
     - candidate passed with its coarse position, N + G and the early flag,
       false alarm (with the early flag of a candidate rejected as early),
       frame end with the end by count and L, overrun cut and
       holdover ending with the symbol cut at (and the detection's position),
       detection taken in holdover
     - the clock itself
   * - close request (seq, op 8)
     - end status 1 or 3, and whether the frame is open at the output
     -
   * - window move (window)
     - direction, from the chained pilot estimator's request, six clocks after
       the report
     - the clock itself
   * - search size (search)
     - log2 N in use
     - the clock after the idle clock that takes it (A + 2 for a write in
       clock A while idle)
   * - gain update (gain)
     - the model's AGC gate
     - the gate of the decision clock allows a step
   * - closing beat (output port)
     - end status 1 or 3 of the model's cut
     -

Slots are taken in turn, slot 0 first after each reset. A slot counts as
free from the clock after it is freed: the preamble slot is freed by the
integer search's response and a symbol's slot in the clock after its final
pass is done. A symbol at or past a cut is freed by the pass scheduler once
it reaches the head of the queue with its FFT done and its report in, which
the model, having no clock for that, takes as the earliest clock it can be.
The check of a job's slot is therefore exact in its number and a lower bound
in its clock.

A window move request is pending from the clock after it and is decided in
the first clock of the wait for a data job that comes from the wait's second
clock on, not within two clocks of the last move applied or of the good
header, in which the frame is not cut and the job is not issued. The job is
issued from the clock after the one that presents pair start + N + 1 once
its slot counts as free, so a due job that waits for its slot takes the
move, and a move that meets an issued job moves the following job. The move
is applied in the clock after its decision. A second request before the
first is applied cancels it when it goes the other way and is dropped
otherwise.

A candidate whose refined position lies more than 16 samples before the end
by count of the last frame with a good header is judged early. While that
frame's boundary holds (its end is recorded and it did not end in holdover,
whatever its latest mark) such a candidate is rejected as a false alarm with
detail 1, and the lock supervisor model is told through
``candidate_early()``. A candidate passed carries the intrude flag
(p + 16 < W + G, with W = E - G/8 of the recording frame) and the moved
flag (p + 64 < E + G) to the lock supervisor model. The end record lapses,
as at the end of a transmission, when the pair presented reaches E + D, D
the sample buffer's depth. When the last
frame's timeline ended with its last data job, an early candidate is judged
in the first clock after the wait for that job's report. The record of that
end is cleared by the resets and by ``transmission_end()``, which the lock
supervisor model calls at the end of a transmission.

The model predicts these counters and events, each with the clock of its
strobe as the Counters and events section of the Sequencer document gives
it: DETECT (every detection taken, stale ones included), FALSE_ALARM (counter
and event), the DETECT event, OVERRUN and the FRAME_CUT event with the cut's
end status, FRAME_CUT (a close request with the frame open), ERASED,
FRAME_END, CFG_ERROR with STATUS.CFG_ERROR, and HDR_OK or HDR_FAIL with the
model's status and corrected bits. It tells the lock supervisor model,
through ``lgn::LockInputs``, of each accepted candidate, header result, data
job, frame end by count (again after every window move), normal timeline
end, cut and datapath clear.

``RxSequencer::agc_gate()`` gives the front end model the gate of any clock
from a record kept by clock. A state change acts on the gate from the clock
after it. The AGC is frozen while a detection that is not stale waits, from
taking a candidate up to the signaling job, and while the header is pending
up to and including the clock that presents pair u(1) - G. A step is free
while the timeline is idle and nothing waits. In data symbols it is enabled
only in the clock that presents an armed step point: the points u(s) - G are
armed at the header result, are not moved by the window moves, and a point
whose pair came before the header is passed over. ``track_enable()`` gives
the frequency recovery's tracking enable by clock.

Values taken from the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification leaves these decisions to timing, so the model takes their
clocks from the design. What is decided in them is the model's.

.. list-table::
   :header-rows: 1

   * - value
     - taken from
     - reason
   * - clock in which a detection is taken
     - stage probe detect, op 2
     - the queue is read once the sequencer returns to it, which depends on
       the processing of the previous frame
   * - clock in which a job is accepted
     - stage probe job
     - a job waits for its slot in turn and for the FFT
   * - clock in which a pass reports done, which frees its slot
     - stage probe seq, op 7
     - the pass pipeline's progress depends on the output's backpressure
   * - clock in which a pass and an estimate request are accepted
     - stage probes pass and chest_req
     - passes wait for the pass pipeline, and through it for the output
   * - clock of the header decoder's result
     - stage probe seq, op 2
     - it follows the signaling symbol's pass, which waits for the pass
       pipeline
   * - clocks of the integer search's response, which frees the preamble
       slot, and of the cross-correlation's request and response
     - stage probes int_cfo and xcorr
     - the search waits for the symbol buffer's read port and the
       correlation for the sample buffer's, and the front end model
       correlates the request in its clock
   * - clock of each FFT output beat, from which the model's pilot report
       clock follows by the Report timing rule of the pilot estimator
     - stage probe fft_out
     - the FFT's input bursts wait for the sample buffer's read port. The
       model's report is handed to the other parts of the model when the
       design's report of the same symbol arrives, and a report clock that
       differs from the model's fails the test
   * - clock of a close request, and for a flush whether a frame is open at
       the output
     - stage probe seq, op 8
     - a cut frame closes once its last beats have reached the output, and a
       flush meets the output in any state
   * - clock of the sample buffer's overrun report
     - stage probe seq, op 6
     - a burst overruns when the FFT's reads are late
   * - clock in which a final-pass beat enters the pass pipeline's output
       FIFO, where LLR_SAT is counted
     - stage probe pass_out, each entry matched with the model's beat of the
       same symbol and carrier, whose saturation is the model's and is
       compared with the probe's
     - the pipeline holds its stages while the output is stalled
   * - clock of the datapath clear
     - stage probe seq, op 11
     - the clear follows the closing beat's transfer at the output
   * - carrier at which a datapath reset or a skew flush cuts a frame
     - the output port
     - where the prefix ends depends on when the request meets the pass in
       progress; the model drops the rest of the frame's beats
   * - hardware reset
     - ``rst_n``
     - it empties the model

Known issues of the model
~~~~~~~~~~~~~~~~~~~~~~~~~

* The holdover state, the latest quality mark and the holdover ending's
  conditions are read from the lock supervisor model, which connects itself
  in every top-level test. With ``+no_lock_model`` or ``+lock_probe_timeline``
  the holdover state is read from the stage probe lock instead.
* Where the testbench forces the detection at the queue's output (the
  xcorr_reach, acq_edge and acq_random tests), the forced detection is taken as
  stimulus and not compared. The model's own head of the queue leaves it in
  the same clock.
* Quality marks and window moves come from the chained pilot estimator of
  the stage comparison, which runs in every top-level test.
* The pass count is ITERATIONS as written at the APB port, read in the clock
  before the first pass is accepted, which is the clock of its decision only
  when the pass pipeline takes the request at once. The model checks only
  that this clock is not before the earliest decision clock of the Pass
  scheduling section, because the clock of a push into an empty queue and of
  the pop after a cut symbol are not seen.
* A slot freed for a symbol at or past a cut is taken as free from the
  earliest clock the pass scheduler can free it, because the probes do not
  show when that symbol reaches the head of the queue.
* The successor check reads LOCK_LEVEL in the clock before the symbol's
  first pass is accepted, while the design compares in the second clock
  after the report of s + 1, so a LOCK_LEVEL write between the two would
  be taken differently. No test names LOCK_LEVEL in its writes.

Results of the receiver model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every top-level test of the test lists (156 runs, the ``top.`` names of
``make test``, run with ``make test ONLY=...`` two at a time) was run on the
receiver model with the detections, searches and report clocks from the
model, LLR_SAT at the pass pipeline's output FIFO, the slots in turn, the
window move and first-pass rules, and the tail check, successor erasure,
moved candidate, a missed frame at E + 5P/2 and end record lapse, against
the design with the same rules and with TRACK.GAIN's earlier reset value of
320. No model comparison differed in any run. 152 runs passed.
acq_detect_1024 and acq_random_256 fail on their own checks and are listed
known failures. deep_null_off and deep_null_atten failed on their own
scoreboard: the gap between their frames 2 and 3 reached the missed frame
at E + 5P/2, so the design and the model both declared a loss of lock and
erased the last data symbol of frame 2, which these runs, with no sample
lost, do not expect. That limit has been withdrawn since (see below). The
figures are the sums over the 156 runs.

.. list-table::
   :header-rows: 1

   * - comparison
     - values compared
     - mismatches
   * - output beats, field by field
     - 2,419,664
     - 0
   * - final-pass beats at the pass pipeline's output FIFO (LLR_SAT)
     - 2,419,654
     - 0
   * - re-estimates of the later passes
     - 4,965,976
     - 0
   * - search sizes
     - 228
     - 0
   * - detections entering the queue
     - 1,003
     - 0
   * - integer CFO results
     - 845
     - 0
   * - cross-correlation results
     - 837
     - 0
   * - detections taken
     - 934
     - 0
   * - FFT jobs
     - 7,161
     - 0
   * - slot descriptors
     - 7,161
     - 0
   * - pass requests
     - 14,446
     - 0
   * - estimate requests
     - 6,294
     - 0
   * - header results
     - 825
     - 0
   * - sequencer strobes
     - 1,535
     - 0
   * - window moves
     - 16
     - 0
   * - gain updates against the model's AGC gate
     - 14,663
     - 0
   * - closing statuses
     - 5
     - 0
   * - counter reads
     - 4,351
     - 0
   * - event log reads
     - 20,304
     - 0
   * - lock state changes
     - 2,377
     - 0
   * - losses of lock, relocks and releases
     - 356
     - 0
   * - front end values
     - 138,727,858
     - 0
   * - stage comparison values
     - 47,381,362
     - 0

The runs met 157 stale detections, 20 false alarms (8 of them early
candidates rejected), 6 cuts, 5 holdover endings, 16 window moves, 69
detections forced by the testbench, 10 symbols erased by the successor or
tail check and 32 lapses of the end record.

With the missed frame at E + 5P/2 withdrawn and TRACK.GAIN's reset value of
80, 78 of the 156 runs were made again (``make test ONLY=...``, two at a
time): the 35 runs of ``dv/top/tests_lock.list`` and 43 others from every
list (e2e, reset, configuration, skew, register, budget, random, reach,
sampling-clock, zeros and deep null runs). No model comparison differed in
any of them. deep_null_off and deep_null_atten pass again.
dropout_256_slip_tail_erase fails on its own check (loss of lock 4.46
periods after the slip, against 4) and is a listed known failure.
zeros_preamble_256 and zeros_preamble_1024 failed on their own scoreboard,
which did not expect the erasure of the last data symbol that the tail
verdict gives after the missed frame. With the runs' checks changed to allow
it, both pass, and so do their _early variants. The other 78 runs were not
made again on these rules.

Front end model
---------------

The front end model (class ``lgn::RxFront``) is written from the Input
interface section of the interface document and from the AGC, Preamble
detector, Frequency recovery and Sample buffer documents. It runs from the
input ports in every clock and holds the input pairing with its skew queues,
the AGC of each antenna with its windows, decisions, gain tags, settle time,
blanking and level output, the sample buffer, the detector's running sums,
metric, plateau rule and detection queue, the integer CFO search, the
cross-correlation, and the frequency recovery: the frequency word and
anchor, the tracking loop, the phase of every burst and the CORDIC rotator.
It hands the derotated and gain-tagged FFT input window of every job to the
FFT model. The files are ``dv/model/lgn_rx_front.cc`` (pairing and buffer),
``lgn_rx_front_agc.cc``, ``lgn_rx_front_det.cc``, ``lgn_rx_front_xcorr.cc``
and ``lgn_rx_front_freq.cc``. ``lgn_rx_front_stage.cc`` compares the model
with the stage probes, and ``lgn_rx_front_dpi.cc`` runs it from
``dv/top/lgn_front_monitor.sv``, which is bound into ``tb_top`` in every
top-level test.

The monitor samples the input ports, the gain ports and the APB port at the
rising edge of every clock and calls the model at the falling edge, once
every stage probe event of that clock has been delivered. The register
fields that the front end reads are kept from the APB writes at the port,
each acting in its first access clock. A hardware reset comes from
``rst_n`` and a datapath clear from ``s_axis_tready`` falling while
``rst_n`` is high.

Its inputs from the other parts of the model are these:

.. list-table::
   :header-rows: 1

   * - input
     - taken from
   * - AGC freeze and step enable of every clock
     - the sequencer model (``RxSequencer::agc_gate``), ORed with the
       model's own detector busy
   * - search size at the detector and the sample buffer
     - the sequencer model (``RxSequencer::search_log2n``)
   * - NCO set and its clock
     - the model's detection taken from the queue (coarse position and
       fractional CFO) and the size of the sequencer model's preamble job.
       The set is made in the clock before that job is accepted
   * - tracking enable in the clock of each report
     - the sequencer model (``RxSequencer::track_enable``)
   * - pilot reports (``cpe`` and the bad mark)
     - the pilot estimator model chained on the FFT model
       (``lgn::listen_reports``), in the clock of the design's report
   * - preamble spectrum for the integer CFO search
     - the FFT model's preamble blocks (``lgn::listen_blocks``)
   * - cross-correlation request (position, size and guard)
     - the detection taken and the sequencer model's preamble job

Every value of the model is compared with the design's in the same run,
and the first difference raises ``$error``. At the end of every test the
monitor prints one line per comparison and a summary line,
``front model: C values compared, M mismatches``, with the first mismatch.

.. list-table::
   :header-rows: 1

   * - comparison
     - compared with
   * - gain code of each antenna in every clock, and every update
     - ``gain_code`` and ``gain_update`` at the port
   * - sample pairs and their gain tags
     - stage probe pair
   * - detector metric of every sample
     - stage probe metric
   * - plateaus and detections entering the queue
     - stage probes plateau and detect (operation 0 and 1)
   * - detection taken from the queue
     - stage probe detect (operation 2)
   * - integer CFO result
     - stage probe int_cfo
   * - cross-correlation request and result
     - stage probe xcorr
   * - every change of the frequency word and every report taken by the
       tracking loop (operation, F, anchor, delta, error)
     - stage probe freq, each matched with the model's oldest change of the
       same operation, and a model change not shown within 4 clocks counts
       as a mismatch
   * - phase of the first beat of every burst
     - stage probe nco
   * - rotator output and compensated FFT input of every sample
     - stage probe fft_in
   * - SKEW counter and event
     - put into ``lgn::predictions()``, which the register check compares
       with the port

The model's frequency word follows the Tracking section exactly. A report is
taken when tracking is enabled in its clock and its mark is good, and its
correction is applied at the first beat of an FFT burst of antenna 0 whose
``nco`` event comes two clocks or more after the report. A set drops the
reports of the clocks before it, a clear those up to its own clock. The
freq stream shows one clear for each of the two clear clocks, and the
model makes both.

The front end provides ``lgn::front_model()`` and ``lgn::observe_front()``,
an observer called after every clock of the model with the stage-probe
clock count. The lock supervisor model reads the AGC level of each antenna
and the pair presented from it.

Values taken from the design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These values are taken from the stage probes because the specification
leaves them to timing or because the part of the model that would give them
does not yet exist:

* The clock in which the sequencer takes a detection from the queue (stage
  probe detect, operation 2). The sequencer model takes the same decision
  from the same probe. In the reach and random acquisition tests the
  detection at the queue's output is injected by the test, so the
  position and fractional CFO taken are the injected ones and the detection
  is not compared.
* The clock of the integer CFO result and of the cross-correlation response
  (stage probes int_cfo and xcorr). The search's answer time depends on the
  symbol buffer's read port.
* The clock in which each burst's first beat leaves the phase stage (stage
  probe nco), which depends on the FFT's and the cross-correlator's
  backpressure. The pilot reports enter the tracking loop in the model's
  own report clock, handed over when the design's report of the same symbol
  arrives.
* The preamble slot of the integer search (stage probe int_cfo), which the
  sequencer model compares with its own preamble slot.

Results of the front end model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 156 runs of Results of the receiver model (``make test ONLY=...``, two at
a time) ran the front end model with the AGC gate, the search size and the
tracking enable from the sequencer model, and its detections, integer
searches and cross-correlations fed the sequencer model. No front end
comparison differed in any run.

.. list-table::
   :header-rows: 1

   * - comparison
     - values compared
     - mismatches
   * - gain codes in every clock, with every update
     - 107,864,567 (14,680 updates)
     - 0
   * - sample pairs and tags
     - 7,041,899
     - 0
   * - detector metrics
     - 7,041,480
     - 0
   * - plateaus and detections entering the queue
     - 1,003 each
     - 0
   * - detections taken
     - 934
     - 0
   * - integer CFO results
     - 845
     - 0
   * - cross-correlation requests and results
     - 1,674
     - 0
   * - frequency word changes and reports taken by the tracking loop
     - 11,459
     - 0
   * - burst phases
     - 16,146
     - 0
   * - rotator output and compensated FFT input samples
     - 8,373,424 each
     - 0
   * - all front end values
     - 138,727,858
     - 0

An earlier run of the same tests, with the sequencer model's gate of that
time, failed 11 runs on a gain update that the model took one clock before
the design. In two of them the design released the AGC in the second clock
after a rejected integer search or a failed header, and the sequencer model
in the first. After that was corrected, acq_detect_256 showed the model's
detector busy falling early when a short run followed a detection still on
its way to the queue. Both models were corrected. The other nine runs were
not traced one by one, and they pass with both corrections.

After the last merge of the sequencer model, which brought its rule for
early candidates, six runs with a detection forced at the queue's output
(xcorr_reach_256_g4, xcorr_reach_256_g8, xcorr_reach_256_g16,
xcorr_reach_512_g16, acq_random_512 and acq_random_256_one_ant) fail on a
gain update that the design makes and the model does not. The sequencer
model left its own queue head waiting when the forced detection replaced it.
Such a detection was stale by the boundary rule until the release at the end
of the transmission turned that rule off, and it then froze the model's AGC
while the timeline was idle. With the head taken out of the queue at the pop
the six runs pass with no front end difference.

Before the tracking latency of the Tracking section was written, the run
top.dropout_256_slip_last showed 2 frequency words and 4 burst phases
different from the model. The report of data symbol 1 arrived one clock
before the first beat of the next FFT burst of antenna 0, the model applied
it to that burst and the design to the next one. The specification now
gives the latency (reports up to two clocks before the burst), the model
follows it and the run's every word, phase and output beat agree. Under
the coverage simulator, top.cfg_midframe read an event log that had
overflowed, and the front end's own comparison of DETECT and FALSE_ALARM
entries did not allow for the dropped ones. That comparison is now the
register check's, which follows the overflow rule. Built for that simulator
as ``scripts/coverage.py`` builds it, without coverage, and run alone with
seed 31, the run passes with 456,982 front end values and every register
read equal to the model (7 events dropped by the full log).

FFT and pilot estimator model
-----------------------------

The model of the middle of the receiver is written from the FFT, Symbol
buffer and Pilot estimator sections. ``dv/model/lgn_rx_fft.cc`` holds the
FFT input controller, which reads each antenna's window of N samples from
the job's start, compensates every sample for its gain tag against the
block's first tag and gives the block exponent, the pipeline in the array
form of the Pipeline arithmetic section with its rounding, halving, clamps
and twiddle table, and the symbol buffer with its four slots and
descriptors. ``dv/model/lgn_rx_chest.cc`` holds the pilot estimator: the
least-squares pilots with their alignment and ramp, both pilot memory banks
with the edge store and the bookkeeping, the preamble seed, the per-symbol
report with its quality mark, the delay tracking with its window move
requests, and the estimate stream with its plan, time and frequency
interpolation and output ramp. The CORDIC, vectoring, logarithm and noise
tables are those of the section.

``dv/top/lgn_stage_check.sv`` is bound into ``tb_top`` in every top-level
test. It runs the model's self-test, which compares the FFT at every size
up to N_MAX with a double-precision transform of the antenna-referred
samples (noise blocks at -18 dBFS, constant tag and a 6 dB tag step) and
runs the pilot estimator on a flat channel with a common phase advance of
0.02 rad per symbol. It then subscribes ``lgn::StageCheck``
(``dv/model/lgn_rx_stage_check.cc``) to the stage probes. TIME_INTERP and
LOCK_LEVEL are taken from the APB writes at the port, a hardware reset from
``rst_n`` and a datapath clear from ``s_axis_tready`` falling while
``rst_n`` is high. Nothing is compared before the first reset ends, because
a random start state can show activity then. The pilot estimator runs twice,
once on the design's FFT output and once chained on the model's own, so a
departure is placed in the first stage that shows it.

Every comparison is strict in every top-level test, and none can be turned
off. The first difference raises an error in the clock after it is found,
with the design's and the model's values. At the end of the run one line
per comparison is printed, ``model stage NAME: C compared, M mismatches``
with the first mismatch below it, then the summary line ``model stages: C
values compared, M mismatches, first: ...``. A run with a mismatch ends
with the result line ``FAIL NAME model stages: M mismatches`` after the
test's own result, so the test fails.

.. list-table::
   :header-rows: 1

   * - comparison
     - model input
     - compared with
   * - FFT input windows
     - ``start`` of the job stream
     - ``sidx`` of every fft_in event
   * - compensation, block exponent and clamps
     - ``raw_re``, ``raw_im`` and ``tag`` of fft_in
     - ``re``, ``im``, ``exponent`` and ``sat`` of fft_in
   * - FFT output beats
     - the design's compensated input (fft_in ``re``, ``im``)
     - every fft_out field
   * - completions
     - the model's blocks
     - fft_done
   * - pilot reports
     - fft_out, int_cfo, xcorr responses, LOCK_LEVEL
     - every pilot field
   * - pilot report clocks
     - the clocks of the fft_out beats, by Report timing of the pilot
       estimator
     - the clock of every pilot event
   * - window moves, on the design's FFT output and chained
     - the model's delay tracking, six clocks after the design's report
     - direction and clock of every window event
   * - estimate beats
     - the bookkeeping when chest_req is accepted, the slot descriptor with
       the request's L and window shift, TIME_INTERP
     - the pass 0 chest events
   * - symbol buffer reads
     - the model's FFT output by slot and its exponents
     - ``y`` and ``y_exp`` of the chest events of every pass

The three runs of ``dv/top/tests_model.list`` (``e2e_256_ti0``,
``bad_symbol_ti0`` and ``phase_jump_180_ti0``) run with TIME_INTERP at 0,
so streams built from a symbol's own pilot phase and the
edges are compared, around a bad symbol and a phase jump as well. A symbol
marked bad is erased without an estimate stream, so the hold of a bad
symbol's own phase is reached only in the unit testbench. With a one-line
fault placed in the model (the halving's rounding, or the scale of the
least-squares pilots) ``e2e_256_ti0`` fails, and the counts show the fault
in the first stage that it reaches.

Every comparison runs in every top-level test. The figures below are the
sums over one run of each of the 138 top-level tests of the test lists
(``make test ONLY=top.``, two at a time), which printed the totals. 133
passed. acq_detect_1024, acq_random_256, dropout_1024_slip_tail_1ant_stall
and dropout_1024_slip_end_1ant_stall fail on their own checks and are
listed known failures, with no stage mismatch. dropout_256_slip_last,
a known failure of the front-end model, fails on the stage comparison as
well. The FFT, the pilot reports, the window moves and the estimates on the
design's own FFT input agree, and the chained path differs through its
input, because 188 FFT input samples of the front-end model differ from the
design's after the slip. acq_noise_256, acq_noise_512, acq_noise_1024 and
fading_stats receive no frame and compare no value. Window moves occur only in the four
sampling-clock runs (sco_256_p50, sco_256_m50, sco_1024_p50 and
sco_1024_m50). The runs held 752 preamble seeds, 346 bad and 9 jump
reports, 89 data streams with time interpolation off, 554 pilot phases
extrapolated at a frame's end, 5,234 held phases turned with a bias, 349
reports that took the residual across time and 20 FFT jobs that
saturated.

.. list-table::
   :header-rows: 1

   * - comparison
     - values compared
     - runs that compared values
     - mismatches
   * - FFT input windows (samples)
     - 7,902,384
     - 134
     - 0
   * - FFT input from the front-end model (samples)
     - 7,901,440
     - 134
     - 188, in dropout_256_slip_last
   * - compensation (samples)
     - 7,901,952
     - 134
     - 0
   * - block exponents and clamps of the compensation (blocks)
     - 12,930
     - 134
     - 0
   * - FFT output beats
     - 7,901,602
     - 134
     - 0
   * - FFT completions
     - 6,699
     - 134
     - 0
   * - pilot reports on the design's FFT output
     - 5,937
     - 134
     - 0
   * - pilot report clocks
     - 5,937
     - 134
     - 0
   * - window moves, on the design's FFT output and chained
     - 16 each
     - 4
     - 0
   * - estimate beats on the design's FFT output
     - 2,780,515
     - 134
     - 0
   * - pilot reports on the model's FFT output
     - 5,937
     - 134
     - 3, in dropout_256_slip_last
   * - estimate beats on the model's FFT output
     - 2,780,515
     - 134
     - 684, in dropout_256_slip_last
   * - symbol buffer reads of the passes
     - 7,706,069
     - 134
     - 577, in dropout_256_slip_last
   * - TIME_INTERP at estimate requests
     - 5,923
     - 134
     - 0

Before the fix of the second report pass, acq_step_window_1024 differed
in the SNR of 2 of its 18 pilot reports, the two symbols after a preamble
that saturated. Their pilots were near full scale, and the design formed
the residuals and the sum of the turned neighbours in 17 bits, where the
Per-symbol report section asks for exact values. With the fix every report
of the run is equal to the model.

The chained path starts from the front-end model where it has the window.
The front-end model hands the FFT input of each job to it with
``lgn::set_fft_source()``, and those samples and tags are compared with the
design's raw FFT input (``fft input from the front-end model``). The
sequencer model can give the chained path its FFT jobs and slot
descriptors through ``lgn::chained_job()`` and ``lgn::chained_descriptor()``.
From the first call on, the chained path takes its window starts, the
descriptors for its pilot estimator and its symbol buffer allocations from
them, and a block with no job of the sequencer model is a mismatch. The
path on the design's own FFT input always takes the jobs and descriptors
from the probes job and slot.

These values are still taken from the probes:

* the jobs and slot descriptors of the chained path, until the sequencer
  model gives them,
* the moment at which the model forms a symbol's report and updates its
  bookkeeping, which is the arrival of the design's report of the same
  symbol, so that a stream planned in between sees the bookkeeping as the
  design does (a report and a request in the same clock are taken in that
  order). The chained report carries the model's own report clock, and a
  design clock that differs from it fails the test,
* the clocks of the FFT output beats, from which that clock is predicted,
* the clock, L and window shift of each accepted estimate request.

The chained results feed the rest of the model. ``lgn::listen_reports()``
gives every report of the chained pilot estimator, with the model's report
clock, to the lock supervisor and frequency tracking models.
``lgn::listen_window_moves()`` gives every window move request of the
chained delay tracking to the sequencer model, six clocks after the model's
report clock. The chained path's preamble seed is released by the front end
model's integer search and cross-correlation, and the path on the design's
FFT input by the probes int_cfo and xcorr.
``lgn::listen_blocks()`` gives every block of the chained FFT, in the clock
of the design's last output beat of the block, to the front end's integer
CFO search. Each FFT job that the FFT model finds saturated adds one to the
predicted FFT_SAT counter, in the clock of the design's completion of that
job.

Lock supervisor model
---------------------

The lock supervisor model (``dv/model/lgn_rx_lock.cc``, class
``lgn::LockSupervisor``) is written from the Loss of lock and holdover,
Event log and interrupt and Resets sections of the interface document and
from the Counters and events and Lock supervisor sections of the Sequencer
document. It runs clock by clock. Every strobe is given with the clock in
which it is raised, the model decides in the clock after it as the design
does, and a new state shows in the clock after the decision. The clocks are
run from the front end model's observer (``lgn::observe_front()``), which
gives the pair presented and the AGC's ``level_valid`` and ``level`` of each
antenna in every clock, so the drop, pause, gap and quiet counts see the
same pairs and levels as the design. ``dv/top/lgn_lock_check.sv`` is bound
into ``tb_top`` and gives the model the hardware reset and the APB writes of
LOCK_RUN and LOCK_POWER, which act from the clock after their first access
clock.

.. list-table:: Inputs of the lock supervisor model
   :header-rows: 1

   * - input
     - taken from
   * - candidate passed with its coarse position, N + G and its intrude and
       moved flags, early flag of a candidate (rejected or passed),
       detection taken as a candidate (with whether its coarse position
       lies before E), data
       jobs, the frame's end by its
       count, frame end, overrun cut, holdover ending, lapse of the end
       record, datapath clear
     - the sequencer model, through ``lgn::LockInputs``
   * - header result, good or failed
     - the receiver model's header decoder, through the sequencer model
   * - quality mark and jump flag of each data symbol
     - the chained pilot estimator of the stage comparison
       (``lgn::listen_reports()``)
   * - pairs presented and AGC levels
     - the front end model
   * - LOCK_RUN, LOCK_POWER, hardware reset
     - the ports

The model holds the four states with the decision table of the Sequencer
document, whether lock is held, the bad and good runs with the recovery
start, the latest mark, the drop, pause and dip runs with the drop's start,
the late drop and whether the frame's end is known, the quiet limit, the
stop record (the first pair after 512 clocks or more with none), the tail
zero and tail stop flags, and the missed-frame watch with its gap and quiet
counts and its dip, pause and candidate flags. A loss of lock is declared only while lock is held, from the
union of its causes in the decision clock (bad run, phase jump, failed
header, input power drop, slipped timeline, missed frame and a bad mark
while the watch runs). The slipped timeline is the early flag of the
sequencer, which places the candidate's refined position more than 16
samples before the end by count of the last frame with a good header, or
the moved flag of a candidate passed (p + 64 < E + G). A missed frame is
declared by the gap count of 7P/2, of 3P after a pause, or of 5P/2 once a
stop counts for the last frame and no candidate is in flight, and never in
a clock in which the transmission ends. P is the larger of N + G of the
last candidate taken, from the supervisor's decision clock of its take
strobe, and N + G of the size and guard in use for searching, which the
sequencer model records with the clock from which it holds. The model also keeps the
tail check of the Sequencer document: the tail wait (watch running, lock
held, and neither 9P/2 pairs after the pair of the watch's start nor 8P
clocks without a pair reached) and the verdict, set when the watch stops
with evidence of lost samples (an intruding candidate, a loss with the
slipped-timeline cause, or a missed frame when no candidate was taken
during the watch or one was taken with its coarse position before E) while
the dip flag is clear or a stop counts, or with the tail zero or tail stop flag set,
each recorded with the clock it holds from. The
sequencer model reads ``holdover()``, ``latest_mark_bad()``,
``detection_ends_frame()``, ``tail_wait()`` and ``tail_verdict()`` through
``lgn::LockView``, and the model tells it of every release at the end of a
transmission
(``RxSequencer::transmission_end()``). They give the state after the last clock that the front
end model has run, which lags the port by up to one input sample period.

The model puts into ``lgn::predictions()`` every state change (with the
clock that the lock probe writes), the LOCK_LOSS counter and the LOCK_LOSS
and RELOCK events, each with the strobe clock that caused it, and the
register check compares them with STATUS.LOCK_STATE, COUNTER and EVENT reads
(see Registers against the model).

.. list-table:: Lock supervisor comparisons
   :header-rows: 1

   * - probe
     - compared
   * - lock
     - every state change, with its previous state and its clock
   * - supervisor, ops 0 to 2
     - every loss of lock with its cause bits, relock and end of
       transmission, with the state and the clock
   * - seq, op 2
     - good or failed of each header result against the model's, in order

The comparisons are made at the end of the run. After a difference the
lists are aligned again on the next record that both show. Each test prints
one line, ``lock: C state changes compared, M mismatches`` with the counts of
the other comparisons and the first mismatch, and a mismatch ends the run
with a failing result line. Nothing is compared before the first hardware
reset, because the probes then show a random start state.

``+no_lock_model`` turns the model off. ``+lock_probe_timeline`` drives it
from the design's own strobes (stage probe seq, ops 0, 2, 3, 4, 5 and 11,
with the early flag of ops 0 and 1, data jobs from the job probe, and the
end by count from the refined position of the xcorr probe) in place of the sequencer model, and
``+lock_probe_reports`` takes the marks from the pilot probe in place of the
chained pilot estimator. No test list uses these three switches, which
are for tracing a difference. The environment variable
``LGN_LOCK_TRACE`` prints each decision.

Values taken from the design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - value
     - taken from
     - reason
   * - clock of the header result
     - stage probe seq, op 2, paired in order with the model's result
     - the signaling symbol's pass waits for the pass pipeline and the
       output, so the header decoder's last soft value is left to timing
   * - moment at which each pilot report is handed over
     - stage probe pilot, through the chained report, which carries the
       model's report clock
     - the model forms the report when the design's report of the same
       symbol arrives, and a report clock that differs fails the test
   * - clocks of the data jobs, the overrun cut and the datapath clear
     - the sequencer model, which takes them from the stage probes job and
       seq (see Values taken from the ports)
     - a job waits for a free slot and the FFT, an overrun for the FFT's
       reads and the clear for the closing beat's transfer

Known issues of the lock supervisor model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The drop, pause, gap and quiet counts follow the front end model's AGC
  levels, which are not probed, so a departure of the front end model's AGC
  from the design can move a power decision by a level window. Such a run
  fails first on the front end model's gain code comparison.
* A header result that the chained path decodes otherwise than the design
  changes the lock states from there on, and the comparison then reports a
  lock difference after the header difference.
* ``holdover()``, ``latest_mark_bad()`` and ``detection_ends_frame()`` lag
  the port by up to one input sample period, because the model runs behind
  the front end model.
* The take strobe is the model's clock of the detection leaving the queue,
  and the supervisor decides on it in the next clock. The candidate flag and
  N + G of the watch follow it from there.

Results of the lock supervisor model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 156 runs of Results of the receiver model (``make test ONLY=...``, two at
a time) ran the lock supervisor model with the tail check, the moved
candidate, the withdrawn missed frame at E + 5P/2 and the end record lapse.
No comparison differed.

.. list-table::
   :header-rows: 1

   * - comparison
     - compared
     - mismatches
   * - lock state changes (lock probe), with their clocks
     - 2,377
     - 0
   * - losses of lock with their causes, relocks and ends of transmission
       (supervisor probe), with their clocks
     - 356 (92 losses, 10 relocks, 254 ends of transmission)
     - 0
   * - header results, good or failed
     - 825
     - 0

In an earlier run of 140 tests, 20 ends of a transmission differed by 8 to
56 clocks in the acq_random and xcorr_reach runs, after the front end
model's AGC had given a gain update that the design did not. The front end
model's AGC agrees with the design in the 156 runs above, and so do these ends.

Floating-point receiver
-----------------------

``dv/model/float_rx.py`` is a NumPy receiver of the same algorithm, run on the
ADC samples and the transmitter record that a test writes with
``+sample_log=FILE`` and ``+record=FILE``. It undoes the logged gain, finds
each frame blind within a window around its recorded start (autocorrelation
of the preamble halves for coarse timing and the fractional CFO, differential
correlation of the even carriers for the integer CFO, cross-correlation with
the preamble for the timing, earliest path within 6 dB of the strongest),
takes each FFT window G/8 early, estimates the channel by least squares at
the pilots, linear interpolation in time over each pilot column, the
column's first pilot held backward before it and its last two pilots
extrapolated after them (so no symbol uses a pilot later than s + 3, as in
the pilot estimator), each pilot first turned for the delay drift over its
age with the pilot estimator's rate and gate (Pilot estimator, Drift rate,
with its floor of 512 and bound of 5120 as 0.5 and 5 angle LSB and every
symbol taken as good),
linear interpolation in frequency,
and a common phase per symbol from its own pilots, and combines the antennas
by maximal ratio with the noise measured on the preamble's odd carriers. It
prints the timing error, CFO, MER and bit errors of each frame.

``--iterations I`` adds I passes of the re-estimation of the Pass pipeline
section on every data symbol, in floating point. A pass combines the
antennas with the current estimate and the pass's noise variance, takes
max-log LLRs in nats with the combined SNR rho, and forms each data
carrier's soft symbol from them with the bits taken as independent: the
expected level of each axis from tanh(LLR/2) of its bits, and the expected
energy. A carrier whose rho is below the combiner's floor of 2^-6 has the
soft symbol 0 and the constellation's mean energy. Pilots take part at their
known value. With the soft symbol X, the prior weight W = 1 + max(0, E - abs(X)^2)
and the current estimate H, each carrier's new estimate is
sum (Y conj(X) + W H) / sum (W + abs(X)^2) over its two neighbours, and the
edge carriers take their own terms. The noise variance of the first pass
is the measured noise times 25/16, and that of each later pass is the noise
plus the estimate's error less 9/16 of the noise, not below 0, per antenna.
The error is measured at the interior pilots, as the sum over them of
abs(V(c-1) + V(c+1) - (P(c-1) + P(c+1)) Y(c)/p(c))^2 over the sum of
(P(c-1) + P(c+1))^2, with V = Y conj(X) the neighbours' virtual pilots and
P = abs(X)^2 their power. The final pass equalizes with the last estimate and its own
noise variance. The FFT windows of this receiver are referred to the useful
part, so the neighbours need none of the turn by the back-off's phase step
that the pass pipeline applies.

``--time-interp 0`` estimates a data symbol from its own pilots alone, as
TIME_INTERP = 0 does, and ``--time-interp 2`` chooses per data symbol as the
pilot estimator does with TIME_INTERP = 2 (Pilot estimator, Choice of time
interpolation), in floating point and with every symbol taken as good. The
flatness and the frequency level are formed on the preamble's own spectrum
at the even columns, over 12 and over 24 carriers, the time level from the
pilots of each symbol four symbols apart, as the larger of their change
after the common phase and the square of that phase advance, on the
antenna with the larger pilot power, carried over from one frame to the
next, the largest single-symbol step of the common phase from the advance
from the previous symbol's own-pilot estimate less a quarter of the
advance over four symbols, and the error terms are the base-2 logarithms
of the ratios of the table there.
A symbol that takes frequency interpolation only gets the estimate of
``--time-interp 0``.

Pass replay
~~~~~~~~~~~

With ``LGN_PASS_DUMP=FILE`` in its environment the receiver model writes the
inputs of every symbol's passes (carrier values and exponents, the pilot
estimate, the noise variances and the window shift). ``make pass-replay
PASS_RUN=name`` runs one ``make mer`` run that way, then replays every data
symbol's passes on those inputs twice, with the model's pass code
(``dv/model/replay/lgn_pass_replay.cc``) and with ``float_rx.reestimate``,
and prints the MER of each pass per frame for both. It separates a loss of
the fixed-point passes from one in their inputs. On
``mer_gain_ci_1024_it3_ti0`` every pass of every frame is within 0.05 dB of
floating point, so the run's 0.91 dB against the floating-point receiver
lies in the inputs: the carrier values, which the tracking loop's frequency
drift under fading spoils (the run with ``+track_gain=0`` is 0.01 dB above
floating point), and two symbols erased by their marks, which the MER
counts as 0.

Ideal channel knowledge
~~~~~~~~~~~~~~~~~~~~~~~

With ``+channel_log=FILE`` the radio model writes the true channel of every
signaling and data symbol: per antenna and active carrier, the mean of each
path's tap over the symbol's nominal FFT window (the useful part backed off
by G/8, on the direct path's time), turned by the path's delay at the
carrier. This is the one-tap channel that a receiver without intercarrier
interference cancellation can at best estimate. The taps include the fading,
the path's Doppler and phase, and every gain of the radio after the paths
(steps, phase jumps, dropouts, the level of the antenna), but not the CFO.
Each symbol's record starts with the converter sample of its window's first
sample. With a sampling-clock offset the delay is taken at the window's
middle against its fractional start.

``float_rx.py --channel FILE`` puts the logged channel into its own frame of
reference and prints each frame's MER with it beside its own: a phase slope
for the distance between its FFT window and the logged one, the CFO left
after its own derotation taken at the window's middle, and the scale of the
transmitter's carriers through its unnormalized transforms
(sqrt(N / 0.75)). The combining uses the noise measured on the preamble. On
the gain runs its least-squares pilots lie about 21 dB below that channel
(the pilots' noise and the intercarrier interference) with a mean phase
difference near 0.01 rad, which checks the frame of reference.

.. list-table:: Floating-point MER in dB and uncoded bit error rate in 10^-3 on the samples of the gain runs (22 frames each, three iterations), ``make reest-study`` on the design of the main line before the soft symbols
   :header-rows: 1

   * - estimate
     - N = 256
     - N = 512
     - N = 1024
   * - ideal channel knowledge
     - 19.36, 1.19
     - 15.91, 6.64
     - 10.83, 37.1
   * - pilots only, frequency interpolation only
     - 17.95, 2.25
     - 14.69, 10.2
     - 9.43, 47.9
   * - pilots only, linear time interpolation
     - 16.27, 4.37
     - 7.11, 49.6
     - -2.28, 260
   * - soft symbols, frequency interpolation only
     - 19.35, 1.90
     - 15.99, 9.46
     - 10.72, 47.2
   * - hard decisions, frequency interpolation only
     - 19.30, 1.97
     - 15.69, 9.75
     - 10.25, 48.3

Ideal channel knowledge gains 1.41, 1.22 and 1.40 dB over the better
pilot-only estimate, against the 1.5 dB that the requirements ask of
re-estimation. On the six frames of each short gain run of ``make mer-ci``
(merged design) it gains 1.42, 1.55 and 1.33 dB, where the design gains
1.44, 1.45 and 0.92 dB and the floating-point receiver 1.39, 1.48 and
1.87 dB. At N = 1024 the floating-point receiver's soft symbols pass the
ideal MER there (11.33 against 10.79 dB).

The MER with ideal channel knowledge is the reference for re-estimation.
It is the MER of this receiver's own one-tap equalizer with no estimation
error, so it keeps the noise and the intercarrier interference of the
Doppler spread. It is not a strict bound on MER: MER also rewards a bias
that draws the equalized point towards a decision, so an estimate that
feeds a carrier's own observation back into its equalization, or one that
shrinks the equalized point in a deep fade, can exceed it without fewer bit
errors. ``make reest-study`` therefore prints the uncoded bit error rate
beside each MER. The cubic fit of the transmitted points over 32 carriers
that it also prints is one more estimator, below the ideal figure, and not
a bound.

Post-equalizer MER
------------------

``make mer`` measures the second target of the requirements on the runs
of ``dv/top/mer_runs.list``, which has the format of the test lists. Each
run is simulated with the probe ``dv/top/lgn_mer_probe.sv`` bound into the
pass pipeline, which writes the equalized symbol x of every data carrier of
a final pass (x / 2048 on the waveform's scale), and with the ADC sample log
and the transmitter record. ``scripts/mer_compare.py`` matches each
delivered frame to the transmitted frame of its length, among the next four,
whose points it fits best, and takes its MER as the ratio of the summed
power of the transmitted points to the summed power of x minus those points
over its data carriers. It runs the floating-point receiver on the same
samples with the run's iterations and time interpolation. The warm-up frame
is left out. A run's MER is that of the mean error-to-signal ratio of its
frames.

A run fails when:

* a frame is more than 1.0 dB below the floating-point receiver on the same
  samples,
* a frame after the warm-up frame is not measured by both receivers (a
  gain run sends 22 frames and needs 20, because a header can fail in a
  deep fade on both antennas, and a short version needs all six), or
* a comparison with the model differs (output beats, stages, front end,
  sequencer, lock supervisor, header or register reads), or any other check
  of the testbench fails, except those below.

At 20 dB under fading the testbench's header check counts the bits that the
BCH code corrected in the channel, its bit error check counts channel
errors, and a symbol whose pilot SNR is under the threshold is erased, so
these checks are printed as notes. An erasure counts as such only when every
scoreboard error of the run is an erased beat. ``scripts/sim_checks.py``
sorts the failed checks of a log by their text, and the other measurement
scripts (``make lock-mer``, ``make dropout``, ``make combining`` and
``make detect``) use it in the same way. A model comparison that stays
failing in a measurement run is listed in ``dv/known_failures.txt`` under
its own name (``mer.RUN.model``, ``lockmer.RUN.model``,
``detect.RUN.model``), apart from the line of the run's figure.
``make mer`` also prints LOCK_LOSS as read at the end of a run when it is
not 0, because a loss of lock erases symbols as a fade does.

.. list-table:: Runs of ``make mer``
   :header-rows: 1

   * - runs
     - stimulus
   * - mer_sweep_N_Aant_itI
     - N = 256 (guard 1/4), 512 (1/8) and 1024 (1/16), A = 1 and 2
       antennas, I = 0 and 3 iterations, time interpolation on. 25 dB, the
       e2e channel (two static paths, the second 1 or 2 samples late at -10
       to -6 dB), CFO up to 0.45 spacing, 70% ready duty with random
       stalls. Frames of QPSK, 16QAM and 64QAM with L = 1, 2, 5 and 32 each,
       then one 16QAM frame of 255 (``+final_frame``). The runs of one size
       and antenna count share a seed, so both iteration counts get the
       same frames, channel and noise
   * - mer_gain_N_itI_tiT
     - N = 256, 512 and 1024, guard 1/16, two antennas, 16QAM, 20 dB per
       antenna, two paths per antenna (the second 1 to 8 samples late at
       -10 to -6 dB), each faded on its own at 1.6 kHz maximum Doppler
       (``+fading=1600``), 22 frames of 32 data symbols back to back.
       I = 0 and 3, T = 1 and 0 (TIME_INTERP), four runs on one seed per
       size

The iteration gain of a size is the better MER of its two runs with three
iterations less the better MER of its two runs with none, each taken over
the frames measured in all four runs. The pilot-only figure is therefore
the one at the better time-interpolation setting,
and the gain must be at least 1.5 dB. The floating-point receiver's gain is
formed the same way from its own four figures.

``make mer-ci`` runs the short versions with the same checks:
mer_sweep_ci_256_1ant_it0 and mer_sweep_ci_1024_2ant_it3 without the frame
of 255, and the three gain groups with six frames each on other seeds.

It also runs the automatic time interpolation against both forced
settings: mer_ti_ci_N_Dhz_tiT at N = 256, 512 and 1024 and D = 0, 500 and
1600 Hz maximum Doppler, 16QAM, 20 dB, two paths (8 samples, -6 dB), no
iterations, with T = 0, 1 and 2 on one seed per case, and the design
review's runs mer_dr17_512_ti1 and _ti2 (two equal paths 50 samples apart,
guard 1/8, 1.6 kHz) and mer_dr18_1024_ti0 to _ti2 (276 Hz, frames of 5 data
symbols). Each run is compared with the floating-point receiver at its own
setting as above. A case fails when its automatic run is more than 0.3 dB
below the better of its forced runs. The dr17 case also fails when the
model's count of data symbols in frequency-only mode, which equals the
design's stream by stream, is not 0, and the dr18 case when the last data
symbol's MER with the automatic choice is more than 1.0 dB below the
frame's other symbols.

.. list-table:: Design MER in dB with TIME_INTERP = 0, 1 and 2, pilot-only estimation, ``make mer-ci`` on the merged design
   :header-rows: 1

   * - N
     - 0 Hz
     - 500 Hz
     - 1.6 kHz
   * - 256
     - 21.40, 21.85, 21.85
     - 17.43, 19.24, 18.83
     - 10.31, 10.22, 10.06 (3 frames)
   * - 512
     - 21.48, 21.75, 21.75
     - 17.93, 17.65, 17.84
     - 15.08, 7.54, 15.08 (5 frames)
   * - 1024
     - 20.87, 21.10, 21.09
     - 17.82, 14.11, 17.76
     - 9.83, -0.41, 9.83

The automatic choice is within 0.3 dB of the better forced setting in
every case but N = 256 at 500 Hz (0.41 dB). In the dr17 runs no data symbol
took frequency interpolation only, and in the dr18 runs the last data
symbol's MER with the automatic choice is 17.88 dB against 17.86 dB for the
frames' other symbols (13.22 against 16.61 dB with linear interpolation
forced). Every model comparison of these runs is equal. The runs at
1.6 kHz with N = 256 and 512 and the dr17 runs lose frames after losses of
lock, and are listed in ``dv/known_failures.txt``.

.. list-table:: Post-equalizer MER in dB, static channels, ``make mer``
   :header-rows: 1

   * - run
     - receiver
     - floating point
     - worst frame, receiver less floating point
     - result
   * - mer_sweep_256_1ant_it0
     - 21.88
     - 21.83
     - -0.13
     - pass
   * - mer_sweep_256_1ant_it3
     - 23.23
     - 23.23
     - -0.09
     - pass
   * - mer_sweep_256_2ant_it0
     - 24.12
     - 24.18
     - -0.26
     - pass
   * - mer_sweep_256_2ant_it3
     - 25.56
     - 25.69
     - -0.38
     - pass
   * - mer_sweep_512_1ant_it0
     - 22.45
     - 22.42
     - -0.04
     - pass
   * - mer_sweep_512_1ant_it3
     - 23.76
     - 23.78
     - -0.09
     - pass
   * - mer_sweep_512_2ant_it0
     - 25.77
     - 25.84
     - -0.19
     - pass
   * - mer_sweep_512_2ant_it3
     - 27.22
     - 27.31
     - -0.15
     - pass
   * - mer_sweep_1024_1ant_it0
     - 22.82
     - 22.75
     - -0.04
     - pass
   * - mer_sweep_1024_1ant_it3
     - 24.24
     - 24.24
     - -0.06
     - pass
   * - mer_sweep_1024_2ant_it0
     - 24.86
     - 24.86
     - -0.07
     - pass
   * - mer_sweep_1024_2ant_it3
     - 26.23
     - 26.28
     - -0.14
     - pass

Every frame of 1 to 255 symbols, of every constellation, with one or two
antennas and at every size, is within 0.38 dB of the floating-point
receiver, with and without iterations. The iterations add 1.3 to 1.5 dB on
these static channels in both receivers. With the earlier TRACK.GAIN reset
value of 1440, a loop gain of 1.5 at N = 1024 and guard 1/16, the frequency
tracking loop oscillated and grew with its report late, and the frames of
32 and 255 symbols at N = 1024 lost up to 7 and 31 dB. The diagnostic run
mer_sweep_diag_1024_2ant_it0_track481 (``make mer ONLY=mer_sweep_diag_``)
writes TRACK.GAIN = 2^19 / (N + G) before the frames, and it had every frame
within 0.23 dB then.

.. list-table:: Iteration gain, 16QAM, 20 dB, two paths faded at 1.6 kHz, ``make mer``
   :header-rows: 1

   * - N
     - receiver MER, 3 iterations (time interpolation on, off)
     - receiver MER, no iterations (on, off)
     - receiver gain
     - floating-point MER, 3 iterations (on, off)
     - floating-point MER, no iterations (on, off)
     - floating-point gain
     - frames measured (on, off)
   * - 256
     - 12.95, 14.17
     - 12.08, 13.72
     - +0.45 dB
     - 18.93, 19.30
     - 16.27, 17.95
     - +1.35 dB
     - 22, 22
   * - 512
     - 3.63, 6.18
     - 2.58, 6.06
     - not measured
     - 10.90, 15.58
     - 6.85, 14.63
     - not measured
     - 19, 5
   * - 1024
     - -2.51, none
     - -2.61, none
     - not measured
     - -0.95, none
     - -2.37, none
     - not measured
     - 18, 0

The receiver misses the required 1.5 dB. At N = 256 it gains 0.45 dB, and
at N = 512 and 1024 its gain could not be measured, because with time
interpolation off it delivered only five frames at N = 512 and none at
N = 1024 after a loss of lock in an early frame. The MERs in the table for
those sizes are over the frames that were measured, so the two settings are
not over the same frames. The floating-point receiver running the same
re-estimation gains 1.35 dB at N = 256. On the design before the merge of
the lock supervisor and the new tracking gain it gained 1.14 dB at N = 512
and 0.74 dB at N = 1024 on the same runs, where the pilot-only estimate with
time interpolation off, from each symbol's own pilots every 12 carriers, is
already the better one. Linear time interpolation over the four-symbol pilot
cycle follows 1.6 kHz poorly at these sizes (a pilot column is refreshed
every 218 microseconds at N = 512 and every 435 at N = 1024, against a
Doppler period of 625).

Under fading the receiver is 0.2 to 9.4 dB below the floating-point
receiver, and the lock supervisor erases many symbols (about 126,000
erased carriers in the runs at N = 512 on the earlier design). Frames are
also lost to false alarms and failed headers at 20 dB. The diagnostic run
mer_gain_diag_512_it0_ti0_track0 (``make mer ONLY=mer_gain_diag_``), which
writes TRACK.GAIN = 0, came within 0.1 dB of the floating-point receiver
before the lock supervisor was merged, but 10.4 dB below after it, with
28 symbols erased and five losses of lock in six frames. The cause of the
erasures and of the lost frames under fading was not traced.

``make mer`` took about 20 minutes in two calls, with two runs at a time on a shared 8-core
machine. The short gain runs of ``make mer-ci`` give +1.32 dB at N = 256
(floating point +1.27 dB) and +0.17 dB at N = 512 (floating point
+1.23 dB) over six frames, and no figure at N = 1024, where two frames were
not delivered.


.. list-table:: Floating-point receiver without iterations, N = 256, 25 dB, e2e channels
   :header-rows: 1

   * - case
     - MER
     - bit errors
   * - 16QAM, one antenna, guard 1/4
     - 20.4 to 22.6 dB
     - 0 to 1 per frame (at most 7e-4)
   * - 64QAM, one antenna
     - 20.6 to 23.5 dB
     - 1e-3 to 1e-2
   * - 64QAM, two antennas
     - 25.5 to 26.9 dB
     - 0 to 1 per frame (at most 1.4e-4)
   * - CFO of 2.3 and 7.4 spacings, N = 256 and 512
     - within 0.003 spacing of the true CFO, timing error 0
     -

Register binding
----------------

The register addresses and fields that the tests use are held in
``dv/top/lgn_tb_regs.sv``, which takes them from the generated register
package. The header check reads HDR_STATUS, HDR_FRAME and HDR_INFO, where
header bit i is information bit 151 - i and the information bits below the
header are zero. The scoreboard reads the output as the Interface section
gives it: each LLR sign-extended in its 8-bit lane, lane i holding bit b_i,
and the logical carrier index c in tuser. Every test first reads the ID
register and then writes FRAME (the test's N and guard, ITERATIONS 0 unless
``+iterations`` is given, TIME_INTERP 1 unless ``+time_interp=0`` is given)
and CONTROL.

Port comparison
---------------

A change that moves a handshake between units by a clock must leave the
content at the top's ports unchanged, though their timing may shift.
``make port-compare REF=DIR DUT=DIR`` runs the tests named in
``dv/top/port_compare.list`` on both checkouts with the same seeds and
compares what crossed the ports. ``QUICK=1`` takes the four runs marked
``quick``, ``ONLY`` names runs, and ``JOBS`` sets the runs at a time (2
unless given). The target is not part of the test command.

With ``+port_record=FILE`` the recorder ``dv/top/lgn_port_record.sv``, bound
into ``lgn_cofdm_rx`` by its ports alone, writes every transaction with its
clock. The ports are read at the falling edge. Without the plusarg the
recorder starts no process and the tests' logs are unchanged. The script
adds the recorder to a checkout whose testbench does not list it.

.. list-table:: Recorded streams
   :header-rows: 1

   * - stream
     - item
     - content compared
   * - ``out``
     - accepted output beat
     - ``m_axis_tdata``, ``m_axis_tuser``, ``m_axis_tlast``
   * - ``gain0``, ``gain1``
     - ``gain_update`` of the antenna
     - ``gain_code``
   * - ``read``
     - APB read
     - address, ``prdata``, ``pslverr``
   * - ``stamp``
     - APB read of TIME or EVENT_TIME
     - address, ``pslverr``
   * - ``write``
     - APB write
     - address, ``pwdata``, ``pslverr``
   * - ``irq``
     - rise of ``irq``
     - none
   * - ``in0``, ``in1``
     - change of ``s_axis_tready``
     - new level, samples accepted before it
   * - ``reset``
     - fall of ``rst_n``
     - none

A stream is the same when both checkouts give the same items in the same
order. Its shift is the DUT's clock less the REF's over the items that
match, and for ``stamp`` the difference of the values read, because these
registers hold clock counts. For each test the script prints both results,
each stream's count, verdict and shift range, and the first item that
differs (with its frame and beat for ``out``). It also prints the samples
accepted by the end of the run, which are not compared, because a test ends
a fixed number of clocks after its last output beat. The report is written to
``port_compare/report.txt`` in the build folder, and the target fails when a
test differs or leaves no record. The tests react to the ports (holds
placed on a given beat, the drain after the last beat), so a shift at the
output can also move later stimulus.

Run time of the test command
----------------------------

The test command (``.ci/run``) runs ``make lint elab`` and then the long
targets in one make call, ``make -j$(nproc) coverage test mutants-ci mer-ci
lock-mer-ci formal``. Every runner takes a job slot of make's jobserver for
each simulation, build or proof (``scripts/job_slots.py``), so the targets
share the cores instead of each starting one job per core. Coverage is
named first because its builds are the longest. The simulator keeps its
compiled design in ``build/sim-cache``, the runners start the first run of
each build alone and the others of that build after it, and the mutant
copies share one build of the C++ model library.

Before these changes the command took 1,973 s on 8 cores. It ran the long
targets with ``make -j3``, so coverage, ``mer-ci`` and ``lock-mer-ci``
waited for a free slot while each running target started one job per core,
and every simulation compiled the whole design again. The table gives what
was measured on the shared machine of this work, at a load of 16 to 50.

.. list-table::
   :header-rows: 1

   * - step
     - measured
   * - lint of one build (Verilator and slang)
     - 14 s, 5.8 s of processor time
   * - elaboration check of one build
     - 2.6 s
   * - top.e2e_256_qpsk without the compile cache
     - 44.5 s, 51.5 s of processor time
   * - the same with the cache filled
     - 6.9 s, 7.9 s of processor time
   * - the same in a mutant copy with one RTL line changed
     - 19.8 s
   * - C++ model library, built once for each mutant copy before
     - 49.8 s, 52 s of processor time
   * - coverage build of the pilot estimator's testbench, four coverage jobs
       at a load of about 45
     - 1,693 s

About 37 s of the 44.5 s of a short top-level test is the compile. The
command compiled the design about 300 times (190 tests, 48 ``mer-ci`` runs,
12 ``lock-mer-ci`` runs and two compiles in each of about 27 mutant
copies), that is about 11,000 s of processor time or 23 minutes of all 8
cores. With the cache the 190 tests fall into 34 builds and the 60 MER runs
into 3, and a mutant copy compiles only the changed unit, so about 1,800 s
of processor time remain. Sharing the model library saves about 1,400 s of
processor time in ``mutants-ci``. The command is therefore estimated at 14
to 16 minutes on 8 cores, bounded by coverage, which took 12.4 minutes alone
on a clean clone. These figures are estimates from the measurements above.
The whole command was not run again.
