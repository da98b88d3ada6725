Pilot estimator
===============

The pilot estimator snoops the FFT output, forms a least-squares channel
estimate at every pilot of every signaling and data symbol, and keeps the
estimates in a pilot memory. On request it interpolates them in time and in
frequency and streams a channel estimate for both antennas in carrier order,
one carrier per clock. The preamble spectrum seeds the memory, so the first
symbols of a frame have an earlier value to interpolate from. After each
symbol's FFT it reports the common phase error, the phase slope, the pilot
SNR and the noise variance per antenna.

The unit is made of five modules in ``rtl/chest``:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``lgn_pilot_estimator``
     - pilot memory banks and their port priority, edge-pilot store,
       reference exponents
   * - ``lgn_pilot_write``
     - FFT snoop, preamble store, seed walk, scale, alignment and ramp of
       every stored value
   * - ``lgn_pilot_interp``
     - estimate stream (time interpolation, frequency interpolation, output
       ramp, output queue)
   * - ``lgn_pilot_report``
     - per-symbol report
   * - ``lgn_cordic``
     - pipelined CORDIC, rotation or vectoring

The sequences, tables and constants are in the package ``lgn_pilot_pkg``.
The pilot sequence w and the preamble sequence p are computed at elaboration
by constant functions that run the generators of the Waveform specification
(sections Pilots and Preamble), so no generated file is involved.

Throughout, N = 2^log2n is the frame's FFT size, K = 3N/4 + 1, C0 = (K - 1)/2,
G is the guard length and B = G/8 = N >> (5 + guard code) is the window
back-off. A carrier c sits at frequency bin k = c - C0. Arithmetic right
shifts (written >>) round towards minus infinity. "Saturate" means limiting
to -32767 .. +32767.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - description
   * - ``clk``, ``rst_n``, ``clear``
     - in
     - clock, asynchronous active-low reset, synchronous datapath clear
   * - ``time_interp``
     - in
     - register field, 1 for linear time interpolation and 0 for none,
       sampled when a request is accepted
   * - ``fft_valid``, ``fft``, ``fft_job``
     - in
     - FFT output stream (no ready) with the job of the block
   * - ``fft_done_valid``, ``fft_done``
     - in
     - not used
   * - ``int_cfo_valid``, ``int_cfo``
     - in
     - integer CFO result, offset m in carriers (even, -16 .. 16)
   * - ``xcorr_valid``, ``xcorr``
     - in
     - cross-correlation result, offset d in samples
   * - ``chest_req_valid``, ``chest_req_ready``, ``chest_req``
     - in, out, in
     - stream request (symbol, slot, slot descriptor)
   * - ``chest_valid``, ``chest_ready``, ``chest``
     - out, in, out
     - estimate stream (``chest_beat_t``)
   * - ``report_valid``, ``report``
     - out
     - one-clock pulse with the per-symbol report (``pilot_report_t``)

Everything the unit uses about a frame comes from the job or the slot
descriptor: bank = ``ctx.parity``, log2n, guard, L = ``ctx.num_data``,
symbol s, kind, pilot phase q = s mod 4 and the cumulative window shift
sigma
(``shift``).

Least-squares estimates
-----------------------

A beat of a signaling or data block with natural bin b is taken as
k = b - N when b >= N/2, else k = b, and c = k + C0. It is a pilot when
0 <= c <= K - 1, c is a multiple of 3, and either c = 0, c = K - 1 or
(c/3) mod 4 = q. Its estimate, per component of the data Y, is

  P = (Y * 24576 + 2^14) >> 15, negated when w[c] = 1,

which is Y (1 - 2 w[c]) 3/4 rounded half up before the sign is applied. The
estimate is then aligned to the bank's reference exponent E (see Preamble
seed) with a = e - E, e being the block exponent of the beat:

.. list-table::
   :header-rows: 1

   * - a
     - aligned value
   * - a > 8
     - 0 stays 0, else +32767 or -32767 by sign
   * - 0 .. 8
     - P * 2^a, saturated
   * - -16 .. -1
     - (P + 2^(-a-1)) >> -a, saturated
   * - below -16
     - 0

Last, the value is rotated to the reference window (see Window ramps) with
t = -k (sigma - B).

Pilot memory
------------

The pilots of one symbol fall on columns j = c/3. Column j carries pilots in
the symbols with s mod 4 = j mod 4, so two entries per column hold the
latest two pilot cycles: the entry of parity floor(s/4) mod 2 (bit 2 of s)
receives the pilot of symbol s. Columns 1 .. N/4 - 1 are kept in one
``lgn_ram_sp`` per bank, N_MAX/4 words of 2 x 2 x 32 bits (one antenna:
2 x 32), written by bit mask one entry at a time. Entry e of antenna a sits
at bits (e * NA + a) * 32, imaginary part in the upper half.

The edge columns 0 and N/4 (carriers 0 and K - 1) carry a pilot in every
symbol. They are held in flops by bank, s mod 4, side and antenna.

The bank is the frame parity, so the tail of one frame is still read from
its own bank while the next frame is seeded and written. The sequencer
starts a frame only when no symbol of the previous frame with the same
parity is still queued.

Each bank memory has one port, given in this order: writes from the write
pipeline, reads of the report walk, reads of the estimate stream. A stream
read that loses waits for the next clock.

Preamble seed
-------------

The preamble block is stored by bin in a further ``lgn_ram_sp`` of N_MAX/2
words of NA x 32 bits: the raw data of every even bin b at address b/2. Its
block exponents e_a and its bank are kept.

The seed walk starts once the preamble block has ended and both an integer
CFO result with ``ok`` set and a cross-correlation result with ``ok`` set
have arrived since its first beat, in either order. The walk first sets the
bank's reference exponent E = max over antennas of e_a. Then for every even
column j = 0, 2, .., N/4 and every antenna:

#. k = 3j - C0 and the preamble is read at bin (k + m) mod N. Because the
   preamble window starts exactly at the NCO anchor, the integer offset m
   shifts the spectrum by m bins and adds no phase, so no rotation for m is
   applied.
#. S = (Y * 23170 + 2^14) >> 15 per component, negated when p[3j/2] = 1
   (Y sqrt(2) (1 - 2p) / 2, rounded half up before the sign).
#. S is aligned with a = e_a - E as in the table above.
#. S is rotated with t = k d.
#. S is written to entry 1 of column j when 0 < j < N/4, and for j >= 2 the
   odd column j - 1 gets ((S(j-2) + S(j)) >> 1) per component.

The ramp follows from the timing. With the coarse position as the preamble
window start, the preamble's useful part starts d samples later, so the
preamble carrier k holds the channel times the preamble value times
exp(-j 2 pi k d / N). Rotating by
exp(j 2 pi k d / N) moves the seed to a window that starts at the useful
part, which is the reference window of the pilot memory. Signaling and data
windows start B samples before their useful part and are brought to the same
reference by t = -k (sigma - B) above, so the seed and the pilots meet
without a phase step. Keeping the memory in this reference rather than at
the back-off also takes the ramp of B off the values that frequency
interpolation works on.

Entry 1 holds the pilot cycle before the first pilots, so the seed acts as
the earlier value of every column until the pilot of cycle 1 (symbols 4 to
7) overwrites it. It counts as one cycle earlier, which keeps the time
weights at quarters.

The walk takes 2 + 2 NA clocks per even column and about 25 more to drain,
about 800 clocks at N = 1024 with two antennas. It injects a value only in
a clock with no FFT beat and none in the next, so the odd-column write can
follow in a free clock. The FFT output of the seeded bank's signaling block
must not start before the walk has ended. An assertion checks this. The
FFT latency from the first input beat to the first output beat
(N + 3 + log2 N_MAX + 3 floor((log2 N_MAX - 1)/2) clocks) is longer than
the walk, so the order holds whenever the signaling job starts at or after
the cross-correlation result.

Estimate stream
---------------

A request is accepted when the previous stream has left completely. It
captures bank, log2n, guard, s, q, kind, L, sigma, the bank's E and
``time_interp``.

Anchors
~~~~~~~

The stream interpolates between anchors, which are columns with a value:

* every column 0 .. N/4 for the signaling symbol, and for a data symbol
  with ``time_interp`` = 1,
* columns 0 and N/4 and the columns j with j mod 4 = q for a data symbol
  with ``time_interp`` = 0.

An edge column takes the symbol's own edge pilot. Any other column j takes
lag = (s - j) mod 4, s' = s - lag, and the entries prev (parity bit 2 of s'
in two's complement, so 1 when s' < 0) and next (the other entry). Its
value is

  h = prev + ((lag (next - prev) + 2) >> 2)

when the symbol is a data symbol, ``time_interp`` = 1, lag is not 0 and
s' + 4 <= L, and h = prev otherwise. The signaling symbol therefore uses its
own pilots and the seed. A data symbol near the end of the frame, whose next
pilot would lie past L, holds the last pilot.

Frequency interpolation
~~~~~~~~~~~~~~~~~~~~~~~

Between two consecutive anchors jl < jr the carriers c = 3 jl + o,
o = 0 .. 3 (jr - jl) - 1, get

  h = (hl 2^14 + W[w] (hr - hl) + 2^13) >> 14, w = 36 o / (3 (jr - jl)),

with W[w] = round(w 2^14 / 36) for w = 0 .. 35 (0, 455, 910, 1365, ..,
15929). Carrier K - 1 takes the value of anchor N/4. The edge pilots make
extrapolation unnecessary.

Output
~~~~~~

Each value is rotated to the symbol's own window with t = k (sigma - B),
k = c - C0, and placed in the output queue (32 beats and a head register
that drives the port).

.. list-table:: Estimate beat
   :header-rows: 1

   * - field
     - value
   * - ``h[a]``
     - estimate of antenna a (antenna 1 is zero in a one-antenna build)
   * - ``exponent``
     - E of the bank, so that h[a] 2^E is in the units of the FFT data
   * - ``carrier``
     - c, from 0 to K - 1
   * - ``pilot``
     - 1 when c is a pilot of symbol s
   * - ``last``
     - 1 for c = K - 1

The stream runs at one carrier per clock while ``chest_ready`` is high and
stalls with it. The first beat is presented 30 or 31 clocks after the
request is taken. Pilot writes of a later FFT block can take a memory
clock, which delays the stream by at most that clock.

The stream of symbol s reads the pilots of symbols s - 3 .. s + 3. The
pilots of symbol s + 4 replace those of s, so the FFT of symbol s + 4 must
not start its output before the stream of s has ended. The four-slot
symbol buffer gives this, because the slot of s is freed only after its
final pass.

Window ramps
------------

A ramp multiplies a value by exp(j 2 pi t / N). The angle is
A = (t mod N) 2^(16 - log2n) in 16 bits, with +pi = 2^15, so values of
2^15 and above are negative. The value is rotated by the CORDIC below, also
for A = 0, where the result can differ from the input by a few LSB.

A window that starts sigma samples later multiplies carrier k by
exp(j 2 pi k sigma / N), which gives the signs of the three ramps: stored
pilots get t = -k (sigma - B), the seed gets t = k d, and the stream gets
t = k (sigma - B) for the requested symbol. Pilots of symbols with
different window shifts therefore meet in one reference before they are
interpolated.

CORDIC
------

``lgn_cordic`` works on 20-bit coordinates X = 4x, Y = 4y and a 17-bit
angle z, with the table ATAN[i] = round(atan(2^-i) 2^15 / pi) =
8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1 for
i = 0 .. 13.

Rotation first folds the angle. For z > 2^14, (X, Y) becomes (-Y, X) and
z becomes z - 2^14, and for z < -2^14, (X, Y) becomes (Y, -X) and z becomes
z + 2^14. Then for i = 0 .. 13, with X' = X >> i and Y' = Y >> i taken
before the step, the step is X -= Y', Y += X', z -= ATAN[i] when z >= 0,
and X += Y', Y -= X', z += ATAN[i] otherwise. The result is
saturate((X 39797 + 2^17) >> 18) per coordinate. The latency is 18 clocks.

Vectoring folds the vector into the right half plane. For x < 0 and y >= 0,
(X, Y) becomes (Y, -X) and z starts at 2^14. For x < 0 and y < 0, (X, Y)
becomes (-Y, X) and z starts at -2^14. Otherwise z starts at 0. Then for
i = 0 .. 13 the step is X -= Y', Y += X', z -= ATAN[i] when Y < 0, and
X += Y', Y -= X', z += ATAN[i] otherwise. The angle is z in 16 bits. The latency is 15
clocks.

Per-symbol report
-----------------

The last beat of a signaling or data block marks the symbol. When the mark
leaves the write pipeline, all of the symbol's pilots are in memory and the
report walk starts. It reads the columns j = j0, j0 + 4, .., N/4 - 4 + q
(j0 = 4 when q = 0, else q), which are the symbol's scattered pilots without
the edges. At walk position i it takes, per antenna, new(i) from the entry
of parity bit 2 of s and old(i) from the other entry, which is the pilot of
symbol s - 4 or the seed. With conj the complex conjugate and all sums over
both antennas unless noted:

.. list-table::
   :header-rows: 1

   * - sum
     - terms
   * - C
     - new(i) conj(old(i)), every i
   * - S
     - new(i) conj(new(i-1)), i >= 1
   * - R_a (per antenna)
     - abs(r)^2 with r = new(i-1) - ((new(i-2) + new(i)) >> 1) per
       component, i >= 2
   * - Q_a (per antenna)
     - abs(new(i-1))^2, i >= 2

Sums are 44 bits. One complex product is formed per clock, so the walk
takes N/16 (2 + 4 NA) clocks, and the report follows about 25 clocks later
(about 665 clocks after the last FFT beat at N = 1024 with two antennas).
This is shorter than an FFT block for every N from 64 up. A symbol that
ends while the previous walk runs waits in a one-entry queue, which only
the smallest formal sizes can reach.

C and S are each normalized before the vectoring CORDIC. With b the index
of the highest set bit of (re or im), where a negative part is first
inverted bit by bit, both parts are shifted right by max(0, b - 14) and kept
to 16 bits.

.. list-table:: Report fields
   :header-rows: 1

   * - field
     - value
   * - ``sym``, ``slot``
     - of the FFT job
   * - ``cpe``
     - (angle of C x R) >> 16 with R = 16384 for s >= 4 and 65536, 32768,
       21845, 16384 for s = 0, 1, 2, 3, with +pi = 2^15. The angle of C is the
       phase advance since the same carriers' previous pilots, which lie
       four symbol periods back, or s + 1 periods back at the preamble for
       s < 4. ``cpe`` is therefore the advance per symbol period, positive
       when the phase advanced. It is unambiguous while the advance stays
       within pi/4 per symbol.
   * - ``slope``
     - angle of S, the phase advance per 12 carriers across the symbol's
       pilots in the reference window. A window that starts late by delta
       samples against the useful part gives 2 pi 12 delta / N.
   * - ``noise_var[a]``
     - min(65535, (min(R_a >> 8, 2^24 - 1) NV) >> 16). The unit is 256
       LSB^2 of ``h`` at the bank's exponent E, for the noise variance per
       carrier of the FFT data (complex, both components).
   * - ``snr``
     - dB in Q8.8 (1/256 dB) from the sums over antennas: 65535 when
       sum R = 0, 0 when sum Q = 0, else
       min(65535, max(0, ((L(sum Q) - L(sum R) - 63) 771 + 128) >> 8))
   * - ``bad``
     - 0. No rule marks a symbol bad yet.

L(x) = 256 e + T[f], with e the index of the highest set bit of x, f the
four bits below it ((16 x) >> e, low four bits) and
T[f] = round(256 log2(1 + f/16)) = 0, 22, 44, 63, 82, 100, 118, 134, 150,
165, 179, 193, 207, 220, 232, 244. The constant 63 is 256 log2(32/27) and
771 is 256 x 10 log10(2), rounded.

NV = round(2^16 32 / (27 n)) over the n residuals of a symbol: n = N/16 - 3
when q = 0 and N/16 - 2 otherwise.

.. list-table:: NV
   :header-rows: 1

   * - N
     - q = 0
     - q = 1, 2, 3
   * - 64
     - 77672
     - 38836
   * - 128
     - 15534
     - 12945
   * - 256
     - 5975
     - 5548
   * - 512
     - 2678
     - 2589
   * - 1024
     - 1273
     - 1253

The factor 32/27 undoes the noise gain of the residual (the 3/4 scale and
the second difference). The second difference is blind to a linear phase
across the pilots but not to channel curvature, so a long delay spread at
N = 256 raises the noise variance and lowers the SNR.

Clear and reset
---------------

``rst_n`` resets every control flop. ``clear`` returns the write pipeline,
the seed walk, the stream and the report walk to idle within one clock,
drops ``chest_valid`` and any report in progress, and forgets the preamble
and the CFO and timing results. The pilot memories, edge store and
reference exponents keep their contents, which the next frame's seed and
pilots overwrite before any stream reads them. A reset also sets the
reference exponents to 0. ``chest_req_ready`` is low while ``rst_n`` is low
or ``clear`` is high, and high in the first clock after either ends.

Verification
------------

The unit testbench (``dv/unit/pilot_estimator``) builds FFT output blocks
from a channel model (flat, two-path, common Doppler phase per symbol, and
Gaussian noise), with the preamble shifted by m bins and ramped by the
timing offset d, and the symbols ramped by their back-off and window
shift. A reference model written from this document follows the same beats
and predicts every stream and every report bit-exactly. Every beat is also
compared with the true channel, and the reports with the true phase
advance, the flat channel's zero slope, and the injected noise variance and
SNR averaged over a frame.

.. list-table::
   :header-rows: 1

   * - case
     - checks
   * - flat channel, N = 256, m = 2, d = 3, bank 0
     - streams of symbols 0 to 6, reports
   * - two paths, m = -4, d = -2, bank 1, block exponents changing per
       symbol and antenna
     - streams, alignment
   * - N = N_MAX, Doppler 0.02 rad per symbol, m = 2, d = 5, window shifts
       0, +1, -2
     - streams across shift changes, cpe
   * - a frame's last three symbols streamed while the next frame's
       preamble, seed and signaling pilots arrive, then the next frame with
       time interpolation off
     - the two banks, both anchor modes
   * - clear after 40 beats of a stalled stream
     - valid dropped, a request taken in the first clock after the clear,
       the stream complete
   * - clear in the seed walk, then a whole frame on the same bank
     - a new seed after the clear
   * - reset in a stream and in a report walk
     - outputs quiet in reset, a request taken in the first clock after
       it, a whole frame after it
   * - six random frames (size, guard, L, m, d, window shifts, block
       exponents from -1 to 1, one to three paths, Doppler, time
       interpolation on or off)
     - streams
   * - noise at 26 dB, 15 data symbols, N = N_MAX
     - mean noise variance within 30%, mean SNR within 1.5 dB

The stream is taken with 70% random ready, and FFT beats come with random
idle clocks. Streams overlap the FFT blocks that the sequencer lets them
meet: the signaling stream runs while symbol 1 arrives, and with time
interpolation off the stream of symbol s runs while symbol s + 1 arrives. The testbench passes at the default build (two antennas,
N_MAX 1024), at one antenna with N_MAX 256 and IN_W 10, at N_MAX 512, and
from a random start state of the unit.
