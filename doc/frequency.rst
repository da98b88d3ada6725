Frequency recovery
==================

The frequency recovery holds the receiver's frequency word and derotates
every burst beat on its way from the sample buffer to the FFT or the
cross-correlator. It takes the fractional carrier frequency offset (CFO) from
the detector, finds the integer CFO in the preamble spectrum, and tracks the
residual offset from the pilot reports. It is built from the NCO
(``lgn_nco``), the CORDIC rotator (``lgn_cordic_rotate``) and the integer
search (``lgn_cfo_search``), joined in ``lgn_freq_recovery``.

Frequency word and phase anchor
-------------------------------

The frequency word F is a signed 32-bit number in cycles per sample times
2^32. The phase of sample index n is

   phase(n) = anchor_phase + F (n - anchor_index)  mod 2^32

where the anchor is a sample index and the phase there. The product uses the
modular difference of the 32-bit indices, and only its low 32 bits are kept.
The rotator multiplies the sample by exp(-j 2 pi phase(n) / 2^32), which
removes an offset of e carrier spacings when F = e 2^32 / N.

The three events that change F are listed below in order of priority. They
take effect in the clock after the event.

.. list-table::
   :header-rows: 1

   * - event
     - F
     - anchor
   * - ``clear``
     - ``cfo_init``
     - index 0, phase 0, pending tracking correction dropped
   * - ``set_valid``
     - ``cfo_init`` + (sign-extended ``set.frac_cfo`` << (17 - log2 N))
     - index ``set.position``, phase 0, pending tracking correction dropped
   * - integer search done with ``ok``
     - F + (sign-extended m << (32 - log2 N))
     - unchanged
   * - tracking correction applied
     - F + D
     - moved first, as described under Tracking

At ``set_valid`` the size N is taken from ``search_ctx.log2n``. The sequencer
holds its captured frame context on that port, and the detection was made at
that size. The fractional term is ``frac_cfo`` / 2^15 spacings divided by N,
which is the shift by 17 - log2 N. Because the integer update keeps the
anchor, the preamble read again after the search and every later symbol see
the total offset removed with no phase added at the anchor. The preamble FFT
window starts at the anchor.

After reset F is 0 and the anchor is at index 0 with phase 0. The sequencer
is expected to clear the datapath before the first acquisition.

Phase of a burst
----------------

A burst is consecutive sample indices of one antenna. The phase of its first
beat is computed from the anchor with a three-stage pipelined multiply (the
low 32 bits of a 32 x 32 product from three 16 x 16 partial products). Each
later beat of the burst adds the F latched at the first beat. Both give
phase(n) exactly, so the reference model may use the formula. The first
beat's phase is taken from F and the anchor as they stand in the clock in
which the beat enters the NCO, which is two clocks before it leaves the
phase stage when the output does not stall. The burst advances by that F,
or by F + D as F stands in the clock the first beat leaves the phase stage
when the burst applies a tracking correction (see Tracking). A frequency
change in mid-burst applies from the next burst.

A first beat does not enter the NCO while another first beat is in the two
multiply stages, so an anchor move always completes before the next burst
reads the anchor. It waits in the input register (see Flow control). Bursts
are at least 32 beats long, so this never stalls in practice.

Tracking
--------

While ``track_enable`` is high, every ``report_valid`` with ``report.bad`` low
adds

   D = (cpe x track_gain) >>> 4

to a pending correction, where ``cpe`` is the signed 16-bit
``report.cpe`` (+pi = 2^15), ``track_gain`` is read as unsigned, the product
is 33 bits signed, and the shift is arithmetic (rounding toward minus
infinity). Several reports before the next burst add up.

The pending correction is applied when the first beat of the next FFT burst
of antenna 0 leaves the phase stage, which is the clock of its ``nco`` probe
event and later than its arrival when the output stalls. That beat's phase
is computed with the old F and old anchor. The anchor then moves to that
beat (its index and that phase), F becomes F + D, and the rest of the burst
advances by the new F. The phase of every later sample is therefore
continuous at the anchor, and the old and new phase laws agree there
exactly. Bursts of antenna 1 and cross-correlation bursts never move the
anchor. A correction that would be applied in the clock of a set or of an
integer update waits for the next FFT burst of antenna 0.

The product of a report is registered, so a first beat that leaves the
phase stage in clock u applies the reports of clocks up to u - 2, and a
report of clock u - 1 or u waits for the next FFT burst of antenna 0. A set
in clock u drops the reports of clocks up to u - 1 and keeps one of clock u,
which starts the new pending correction. A clear in clock u drops the
reports of clocks up to u. An integer update drops no report.

With a symbol period of N + G samples, a residual offset of f cycles per
sample gives a phase advance of 2^16 f (N + G) per symbol in ``cpe`` units,
so a deadbeat correction needs a gain of 2^20 / (N + G). This is 963 at
N = 1024 and 3855 at N = 256, both with a 1/16 guard. The pilot report
averages the advance over the four-symbol pilot cycle and arrives a symbol
after it, so the loop sees a delay of about three symbol periods, and a
first-order loop with that delay needs a gain below about 0.45. The reset
value of ``track_gain``, 20, is a loop gain of 0.005 at N = 256 with a 1/16
guard, 0.021 at N = 1024 with a 1/16 guard and 0.024 at N = 1024 with a 1/4
guard, so the loop is stable at every size and guard without a write. An
earlier reset value of 1440 (a loop gain of 1.5 at N = 1024) diverged within
about 35 symbols.

The loop is kept slow because it takes the common phase of a fading channel
into the NCO as well as a frequency offset. Under two paths faded at 1.6 kHz
at N = 1024 a gain of 80 moved the NCO by up to about 0.08 carrier spacings
within a frame, and the intercarrier interference of that offset limits what
re-estimation recovers. With the delay above the loop also follows that phase
late, so the phase of the stored pilots bends across the four symbols that
time interpolation takes as a straight line. The table gives the MER of
the design minus that of the floating-point receiver, over the frames and
on the worst frame, for the reset values 80 and 20 on the same seeds.

.. list-table:: Design against the floating-point receiver, 1.6 kHz fading, ``make mer-ci``
   :header-rows: 1

   * - run
     - mean, 80
     - worst frame, 80
     - mean, 20
     - worst frame, 20
   * - ``mer_gain_ci_256_it3_ti1``
     - +0.33 dB
     - -0.17 dB
     - +0.17 dB
     - -0.13 dB
   * - ``mer_gain_ci_256_it3_ti0``
     - -0.05 dB
     - -0.19 dB
     - -0.09 dB
     - -0.28 dB
   * - ``mer_gain_ci_256_it0_ti1``
     - -0.08 dB
     - -0.97 dB
     - -0.33 dB
     - -0.90 dB
   * - ``mer_gain_ci_256_it0_ti0``
     - -0.10 dB
     - -0.30 dB
     - -0.15 dB
     - -0.27 dB
   * - ``mer_gain_ci_512_it3_ti1``
     - -0.14 dB
     - -2.44 dB
     - -0.22 dB
     - -2.18 dB
   * - ``mer_gain_ci_512_it3_ti0``
     - +0.04 dB
     - -0.29 dB
     - +0.06 dB
     - -0.10 dB
   * - ``mer_gain_ci_512_it0_ti1``
     - -0.44 dB
     - -1.51 dB
     - -0.17 dB
     - -0.81 dB
   * - ``mer_gain_ci_512_it0_ti0``
     - +0.08 dB
     - -0.25 dB
     - +0.08 dB
     - -0.09 dB
   * - ``mer_gain_ci_1024_it3_ti1``
     - +0.12 dB
     - -1.17 dB
     - +0.46 dB
     - -0.19 dB
   * - ``mer_gain_ci_1024_it3_ti0``
     - -0.91 dB
     - -1.58 dB
     - -0.16 dB
     - -0.71 dB
   * - ``mer_gain_ci_1024_it0_ti1``
     - +1.13 dB
     - -0.43 dB
     - +0.93 dB
     - -0.05 dB
   * - ``mer_gain_ci_1024_it0_ti0``
     - +0.04 dB
     - -1.00 dB
     - +0.85 dB
     - -0.19 dB

Every frame starts from its own preamble estimate, so the residual offset
that the loop must take out is small, and the static runs of ``make mer-ci``
are within 0.01 dB of their figures with 80. Software that changes N or G on a static channel may set up to
0.4 x 2^20 / (N + G) for a loop gain of 0.4.

CORDIC rotator
--------------

The rotator is a pipeline of 21 stages at one beat per clock. Its input is the
16-bit raw sample (IN_W bits sign-extended) and its output is in the same
units.

1. Rotation angle. a = -phase mod 2^32. The quadrant is
   q = ((a + 2^29) >> 30) mod 4, and the residual r = a - q 2^30, read as a
   signed 32-bit number, lies in [-2^29, 2^29). The residual angle is
   z0 = r >>> 6, in units of 2^-26 cycle.
2. Quadrant rotation, exact. The input is widened to 24 bits and scaled by
   2^6 (x = re 2^6, y = im 2^6), then turned by q quarter turns:
   q = 1 gives (-y, x), q = 2 gives (-x, -y), q = 3 gives (y, -x).
3. Eighteen micro-rotations, i = 0 to 17. When z >= 0:
   x' = x - (y >>> i), y' = y + (x >>> i), z' = z - A[i]. Otherwise:
   x' = x + (y >>> i), y' = y - (x >>> i), z' = z + A[i]. All shifts are
   arithmetic. A[i] = round(atan(2^-i) 2^26 / (2 pi)), which gives
   8388608, 4952084, 2616545, 1328199, 666677, 333664, 166872, 83441, 41721,
   20861, 10430, 5215, 2608, 1304, 652, 326, 163, 81.
4. Gain compensation. x and y are multiplied by 159188, which is
   round(2^18 / 1.646760) for 18 iterations.
5. Rounding and saturation. out = (p + 2^23) >>> 24 for each product p,
   saturated to [-32768, 32767].

The output stays within 0.82 LSB (vector error) of the exact rotation,
clipped to the 16-bit range, over every beat of the unit testbench, and the
reference rotator stays below 0.9 LSB over 20,000 random samples and phases
that include the full-scale corners.

Beats keep their other fields (tag, sidx, ant, dest, first, last) and leave on
``fft`` when ``dest`` is DEST_FFT or on ``xcorr`` when it is DEST_XCORR.

``fft_clip`` gives the AGC's clip test of the raw sample that a beat on
``fft`` was rotated from: the low IN_W bits of its I or its Q part are at
least ``clip_level`` x 2^(IN_W-8) or at most minus that, and
``clip_level`` is not 0. The test is made on the raw sample, which travels
with the beat, because the rotated parts no longer show the converter's
limits. ``clip_level`` is registered in the unit, so the flag of a beat
presented in clock t uses the level of clock t - 1.

Flow control
------------

The pipeline (three NCO stages and 21 rotator stages, 24 clocks of latency)
has one enable, which is high while the output spill register is empty. A
beat at the rotator output that its destination does not take in the clock
it is offered moves into the spill register, the pipeline stops, and the beat
is offered from there until it is taken. The pipeline advances again in the
clock after that. Every beat stays on ``fft`` or ``xcorr`` unchanged from
the clock it is first offered until it is taken.

A beat that the NCO cannot take, because the pipeline has stopped or because
of the first-beat spacing, is accepted into a one-beat input register and
enters the NCO from there. ``in_ready`` is the inverse of that register's
valid flag. The register adds no latency, because a beat offered while the
NCO can take it enters the NCO in the clock in which it is accepted.

``in_ready``, ``fft_valid``, ``xcorr_valid``, ``fft``, ``xcorr`` and
``fft_clip`` depend only on registers of the unit, so no combinational path
runs from an input port to an output port.

Integer CFO search
------------------

A ``search_req`` names the symbol-buffer slot of the preamble spectrum and its
frame context. The search reads the N bins once, in frequency order from bin
N/2 (k = -N/2) up to bin N/2 - 1, at address slot x N_MAX + bin, one request
per clock while ``rd_ready`` is high. Responses come back in order, both
antennas in one word.

Differential products are formed for every even k from -N/2 to N/2 - 4:

   D[k] = sum over antennas of Y_a[k] conj(Y_a[k + 2])

with exact 33-bit products, summed to 34 bits, then shifted right by 12
(arithmetic) to 22 bits. The known sequence is s[i] = (1 - 2 p[i])
(1 - 2 p[i + 1]) for i = 0 to 3N/8 - 1, with p the preamble sequence of the
waveform. For each of the 17 offsets m = -16, -14, ..., 16 a 32-bit complex
accumulator sums

   C[m] = sum over i of s[i] D[2i - 3N/8 + m]

over the terms whose D was formed. The sign for all 17 offsets comes from one
sliding window on the preamble generator, so no table is stored.

Each accumulator adds the low 16 bits of a term in the clock of the term and
the upper 16 bits with the carry in the next clock. Terms come at most every
second clock, and the drain after the last response lasts three clocks, so
the scaling always reads complete sums.

After the last response the accumulators are scaled by a common shift: with
B the highest set bit over all 34 magnitudes (ones' complement for negative
values), the shift is B - 14 when B >= 15, else 0, and each part is shifted
right arithmetically to 16 bits. The powers are |C|^2 = re^2 + im^2 (32 bits
unsigned). The offsets are scanned from m = -16 upward, keeping the largest
power (the first one wins a tie) and the largest of the others.

.. list-table:: Search result
   :header-rows: 1

   * - field
     - value
   * - ``search_done.offset``
     - m of the largest power
   * - ``search_done.ok``
     - largest power nonzero and at least 1.5 times the second largest
       (second + floor(second / 2) <= largest)

The criterion of 1.8 dB passes most frames at 0 dB per antenna, also when a
level step inside the preamble spreads its spectrum (10 more of 500 frames
detected at N = 256 in the top-level detection run than with 3 dB), and
rejects most noise-only spectra. The cross-correlation then rejects what
is left. With ``rd_ready`` high throughout, the search answers about N + 45 clocks
after its request. At N = 32 and 64 the band with the search range exceeds
N/2, and offsets whose terms fall outside the bins read are evaluated on the
remaining terms only.

Clear
-----

``clear`` empties the input register, the pipeline and the spill register,
stops the search (its result is not sent), drops any pending tracking
correction, loads ``cfo_init`` into F and puts the anchor at index 0 with
phase 0. The symbol buffer drops every read that is in flight at a clear
(Symbol buffer, Clear and reset), so the search zeroes its count of reads
in flight in every clock in which ``clear`` is high, and
``search_req_ready`` is high again from the clock after the clear. Counting
those reads kept ``search_req_ready`` low for good after a datapath reset in
the middle of a search.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - use
   * - ``cfo_init``, ``track_gain``
     - in
     - configuration fields of the same names
   * - ``set_valid``, ``set``
     - in
     - detection taken up by the sequencer (position, fractional CFO)
   * - ``in_valid``, ``in_ready``, ``in``
     - in
     - burst beats from the sample buffer
   * - ``fft_valid``, ``fft_ready``, ``fft``
     - out
     - derotated beats with ``dest`` DEST_FFT
   * - ``clip_level``
     - in
     - AGC_LEVEL.CLIP_LEVEL, registered in the unit
   * - ``fft_clip``
     - out
     - with ``fft_valid``, the raw sample of the beat is clipped
   * - ``xcorr_valid``, ``xcorr_ready``, ``xcorr``
     - out
     - derotated beats with ``dest`` DEST_XCORR
   * - ``search_req_valid``, ``search_req_ready``, ``search_slot``, ``search_ctx``
     - in
     - integer search request; ``search_ctx.log2n`` is also read at ``set_valid``
   * - ``search_done_valid``, ``search_done``
     - out
     - one-clock result pulse
   * - ``rd_valid``, ``rd_ready``, ``rd``, ``rsp_valid``, ``rsp``
     - out, in
     - symbol-buffer read port b
   * - ``track_enable``, ``report_valid``, ``report``
     - in
     - pilot reports (``cpe`` and ``bad`` are used)
   * - ``cfo``
     - out
     - current F for the status register

Verification
------------

The unit testbench (dv/unit/freq_recovery) checks every output beat bit for
bit against a reference NCO and rotator written from this section, with
random backpressure, bursts of both antennas and both destinations, and a
32-bit index wrap. It measures every output beat against an exact rotation,
runs the integer search at m = -16 and +16 at N = 256 and 1024 and at
intermediate offsets with noise, checks the frequency word after each
update, counts ``ok`` on noise-only spectra, and feeds a tone through eight
contiguous bursts with three tracking updates, measuring the largest change
of the sample-to-sample phase step at the derotator output (0.0021 rad, the
quantization of a 1000-LSB tone). Every beat on ``fft`` has its
``fft_clip`` compared with the clip test of its raw sample at the previous
clock's ``clip_level``, while ``clip_level`` changes now and then among
values near 0, 60, 120 and 180. A clear in mid-burst is checked to leave
nothing in the pipeline. Compiled with ``LGN_UNIT_ONE_ANT`` defined, the
testbench runs the one-antenna build.
