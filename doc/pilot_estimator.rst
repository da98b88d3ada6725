Pilot estimator
===============

The pilot estimator snoops the FFT output, forms a least-squares channel
estimate at every pilot of every signaling and data symbol, and keeps the
estimates in a pilot memory. On request it interpolates them in time and in
frequency and streams a channel estimate for both antennas in carrier order,
one carrier per clock. The preamble spectrum seeds the memory for the
signaling symbol. After each symbol's FFT it reports the common phase
advance, the phase slope, the pilot SNR of the combined antennas and the
noise variance per antenna, and marks the symbol bad when its pilots are too
noisy, its common phase jumped or its window has lost samples on every
antenna that carries signal. Pilots of a bad symbol are kept out of time
interpolation, and so are those of a symbol with lost samples on any
antenna, and the signaling symbol's when the input level stepped
during the acquisition. From the phase slope it tracks the delay of the symbols
against their FFT windows and asks the sequencer to move the window by one
sample when the delay has drifted by half a sample.

The unit is made of these modules in ``rtl/chest``:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``lgn_pilot_estimator``
     - pilot memory banks and their port priority, edge-pilot store,
       reference exponents
   * - ``lgn_pilot_write``
     - FFT snoop, preamble store, seed walk, scale, alignment and ramp of
       every stored value, registered memory write
   * - ``lgn_pilot_flatness``
     - flatness bit and frequency level of the seed for the choice of time
       interpolation
   * - ``lgn_pilot_book``
     - bookkeeping of the pilot memory per bank
   * - ``lgn_pilot_interp``
     - estimate stream: request, stream context and anchor walk
   * - ``lgn_pilot_anchor``
     - drift turn and time interpolation of the anchor columns, and the
       anchor queue
   * - ``lgn_pilot_freq``
     - frequency interpolation, output ramp and output queue
   * - ``lgn_pilot_plan``
     - choice of time interpolation and per-phase plan of a stream:
       entries, weights and phase corrections
   * - ``lgn_pilot_report``
     - per-symbol report: mark queue, report walk, phase advance and step,
       report register
   * - ``lgn_pilot_operands``
     - column values of the walk, turned pilots and phasors, operand choice
   * - ``lgn_pilot_product``
     - complex product of the walk, one per clock
   * - ``lgn_pilot_sums``
     - the ten sums of the report
   * - ``lgn_pilot_angles``
     - normalization of a sum and its angle
   * - ``lgn_pilot_level``
     - logarithms, SNR and noise variance
   * - ``lgn_pilot_mark``
     - quality mark and its registers
   * - ``lgn_pilot_acc``
     - accumulator added in two halves
   * - ``lgn_pilot_vector``
     - iterative CORDIC that takes the angle of a vector
   * - ``lgn_pilot_timing``
     - delay tracking, window move requests and the drift rate
   * - ``lgn_cordic``
     - pipelined CORDIC, rotation or vectoring
   * - ``lgn_pilot_phasor``
     - iterative CORDIC that turns a unit vector by an angle

The sequences, tables and constants are in the package ``lgn_pilot_pkg``.
The pilot sequence w and the preamble sequence p are computed at elaboration
by constant functions that run the generators of the Waveform specification
(sections Pilots and Preamble), so no generated file is involved.

Throughout, N = 2^log2n is the frame's FFT size, K = 3N/4 + 1, C0 = (K - 1)/2,
G is the guard length and B = G/8 = N >> (5 + guard code) is the window
back-off. A carrier c sits at frequency bin k = c - C0. The pilot phase of
symbol s is q = s mod 4, and column j = c/3 carries the pilots of phase
j mod 4. Arithmetic right shifts (written >>) round towards minus infinity.
"Saturate" means limiting to -32767 .. +32767. Angles are 16-bit two's
complement with +pi = 2^15, and sums of angles wrap.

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
     - register field FRAME.TIME_INTERP: 0 for frequency interpolation
       only, 1 for linear time interpolation, 2 or 3 for the unit's own
       choice (see Choice of time interpolation), read while a request is
       presented and sampled when it is accepted
   * - ``snr_low``, ``phase_jump``
     - in
     - LOCK_LEVEL.SNR_LOW (dB in Q8.8) and LOCK_LEVEL.PHASE_JUMP (angle),
       read when a report is formed
   * - ``fft_valid``, ``fft``, ``fft_job``
     - in
     - FFT output stream (no ready) with the job of the block
   * - ``fft_done_valid``, ``fft_done``
     - in
     - FFT completion, of which only the gap flags ``done.gap`` and the
       slot are used (see Quality mark)
   * - ``int_cfo_valid``, ``int_cfo``
     - in
     - integer CFO result, offset m in carriers (even, -16 .. 16)
   * - ``xcorr_valid``, ``xcorr``
     - in
     - cross-correlation result, offset d in samples
   * - ``cut_valid``, ``cut_bank``, ``cut_sym``
     - in
     - one-clock pulse of a frame's cut from the sequencer, with the
       frame's bank and the symbol at which it is cut
   * - ``level_step``, ``level_step_bank``
     - in
     - the level step rule (Interface, Spoilt acquisitions) found a step in
       the frame of that bank, held until the next candidate passes the
       cross-correlation
   * - ``chest_req_valid``, ``chest_req_ready``, ``chest_req``
     - in, out, in
     - stream request (symbol, slot, slot descriptor); ready is a flip-flop
   * - ``chest_valid``, ``chest_ready``, ``chest``
     - out, in, out
     - estimate stream (``chest_beat_t``)
   * - ``report_valid``, ``report``
     - out
     - one-clock pulse with the per-symbol report (``pilot_report_t``)
   * - ``window_move_valid``, ``window_move_later``
     - out
     - one-clock request to move the FFT window by one sample, later when
       ``window_move_later`` is 1 and earlier when it is 0

Everything the unit uses about a frame comes from the job or the slot
descriptor: bank = ``ctx.parity``, log2n, guard, L = ``ctx.num_data``,
symbol s, kind, pilot phase q and the cumulative window shift sigma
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
t = -k (sigma - B). Every stored pilot is therefore in the same window,
whatever window shift its symbol had, and pilots of symbols on either side
of a window move meet without a phase ramp between them.

Pilot memory
------------

Columns 1 .. N/4 - 1 are kept in one ``lgn_ram_sp`` per bank, N_MAX/4 words
of 2 x 2 x 32 bits (one antenna: 2 x 32), so every column has two entries.
Entry e of antenna a sits at bits (e * NA + a) * 32, imaginary part in the
upper half. A symbol's pilots are written into the entry of their column
that does not hold the newest good pilot of their phase (see Bookkeeping),
so the newest good pilot survives a bad symbol. The write is registered, so
a value reaches the memory one clock after it leaves the ramp rotator and
the mask pins of the memories are driven by flip-flops (synthesis keeps
one per entry and antenna, each driving 32 pins through buffers) rather
than by decoding logic.

The edge columns 0 and N/4 (carriers 0 and K - 1) carry a pilot in every
symbol. They are held in flops by bank, s mod 4, side and antenna, and a
stream uses the edge pilots of its own symbol.

The bank is the frame parity, so the tail of one frame is still read from
its own bank while the next frame is seeded and written. The sequencer
starts a frame only when no symbol of the previous frame with the same
parity is still queued.

Each bank memory has one port, given in this order: writes, reads of the
report walk, reads of the estimate stream. A read that loses waits for the
next clock.

An antenna left out of a frame (``ctx.ant_off``, see Spoilt acquisitions in
the interface document) contributes nothing to its data symbols. Each bank
keeps the ``ant_off`` of the job of the last FFT beat snooped for it, which
is 0 for the preamble, seed and signaling jobs and the frame's decision for
its data jobs. Every word that the report walk or the estimate stream reads from the
bank, and every edge pilot that a stream uses, holds zero for an antenna so
marked. The seed and signaling pilots of that antenna were stored before the
decision, and its data pilots are zero because the FFT zeroes its samples,
so its estimates and its report sums are zero. The reference exponent, the
flatness bit, F and V of the seed leave out an antenna whose block of the
seeding job is out of range (see Preamble seed). An antenna left out only for
its signaling block is still covered by them, because the seed walk ends
before the signaling block leaves the FFT.

Bookkeeping
-----------

``lgn_pilot_book`` keeps, for each bank:

.. list-table::
   :header-rows: 1

   * - field
     - contents
   * - ``tag[p][e]``, ``seed[p][e]``
     - symbol whose pilots entry e of the columns of phase p holds, and
       whether it is the seed
   * - ``newest[p]``
     - entry with the newest good pilots of phase p
   * - ``newest_cpe[p]``
     - ``cpe`` of the report of that symbol
   * - ``advance[s mod 8]``, ``advance_ok[s mod 8]``
     - phase advance of symbol s since symbol s - 1 (see Per-symbol report)
   * - ``reported``
     - last symbol reported
   * - ``rate``
     - ``cpe`` of the last good report
   * - ``jump_valid``, ``jump_sym``, ``jump_angle``
     - last phase jump of the frame: its symbol and its step
   * - ``freq_flat``, ``freq_level``
     - the flatness bit and F of Choice of time interpolation, F 16 bits
       signed
   * - ``curve_level``
     - V of the seed walk, 16 bits signed
   * - ``cut_valid``, ``cut_sym``
     - whether the frame of the bank was cut, and the symbol at which it was
       cut
   * - ``level_step``
     - whether the level step rule found a step in the frame of the bank
   * - ``time_level``, ``residual_level``, ``time_valid``
     - X and X_r of Choice of time interpolation, 16 bits signed each, and
       whether a report has set them, one value of each for both banks

The time of an entry is its tag, or -1 for the seed, the preamble's place
one symbol period before the signaling symbol. A pilot whose time is before
``jump_sym`` is taken as turned by ``jump_angle`` when it is used for a
symbol at or after ``jump_sym``.

The seed walk resets the bank: tag[p][1] = p - 4 with the seed flag,
tag[p][0] = p - 8, newest[p] = 1, ``reported`` = -1 and every other
field 0 but ``time_level``, ``residual_level`` and ``time_valid``, which it
keeps.
``freq_flat``, ``freq_level`` and ``curve_level`` take the values of its
seed when the walk ends. Each report of symbol s with pilot phase q, written into entry e, sets
tag[q][e] = s, clears seed[q][e], sets ``reported`` = s and
``advance[s mod 8]``, and when the symbol is good also newest[q] = e,
newest_cpe[q] and ``rate`` to its ``cpe``. A jump sets the jump fields,
and because the pilots of a jump symbol are sound (its SNR is not low), it
also sets newest[q] = e with newest_cpe[q] = 0 and ``rate`` = 0, so the
prediction starts again after the jump. A symbol marked for its SNR or for
a gap, and a symbol whose pilots are kept out for a gap on one antenna (see
Quality mark), leaves newest[q] on the previous good pilot, which the next
pilot of phase q does not overwrite. A kept-out symbol that jumped still
sets the jump fields and ``rate`` = 0, but not newest[q].

A cut sets ``cut_valid`` and ``cut_sym`` of its bank when ``cut_valid`` of
the bank is 0, and a later cut of the bank is ignored. A report of symbol
s >= ``cut_sym`` of a bank whose ``cut_valid`` is set is past the cut. It
is booked as a bad symbol that did not jump, whatever its own mark: it
sets tag[q][e], clears seed[q][e] and sets ``reported`` and
``advance[s mod 8]``, with ``advance_ok[s mod 8]`` 0, and leaves every other
field as it is. It does not qualify for the time level. Such a symbol is
never delivered, and its window may have been read after the sample
buffer overwrote it, so its pilots must not reach the streams of the
symbols before the cut. The report itself leaves the unit with its own
mark.

In every clock in which the port ``level_step`` is high with
``level_step_bank`` = b, except that of bank b's seed walk, ``level_step``
of bank b is set, so it is set whether the step is known before the seed
walk or after it. The seed walk clears it. In a bank whose ``level_step`` is
set, the entry of phase 0 whose tag is 0, which holds the signaling
symbol's pilots, counts as the seed for every data symbol, both in the
cases of Plan and in the test of Per-symbol report for the time level. The
newest entries, the reports, ``rate`` and the signaling symbol's own stream
are as without the step, because a level step turns no phase. The step is
known in the clock after the newest pair leaves a block of 128 pairs inside
data symbol 1's window, before that symbol's FFT ends, so before any data
symbol's stream or report. Data symbols 1 to 3 then hold the pilots of data
symbol 4 backward, a symbol that would extrapolate from the signaling
symbol's pilots holds data symbol 4's forward, a frame of fewer than four
data symbols bridges the columns of phase 0, and data symbol 4's report
does not qualify for the time level. Data symbol 8 writes over the
signaling symbol's pilots.

A report that qualifies for the time level (see Per-symbol report)
with levels x and x_r sets ``time_level`` of both banks to x when
``time_valid`` is 0, and otherwise to ``time_level`` +
((x - ``time_level``) >> 1), the difference taken in 17 bits. It sets
``residual_level`` of both banks from x_r by the same rule, and sets
``time_valid`` of both banks. The
level describes the channel rather than the frame, so it carries over from
one frame to the next and serves a frame's first symbols. A hardware reset sets
``reported`` to 255 and every other field to 0, so a request made before any
seed is taken at once. ``clear`` leaves the bookkeeping as it is.

Preamble seed
-------------

The preamble block is stored by bin in a further ``lgn_ram_sp`` of N_MAX/2
words of NA x 32 bits: the raw data of every even bin b at address b/2. Its
block exponents e_a and its bank are kept.

The FFT transforms every preamble at the coarse position, which the integer
CFO search reads. When the cross-correlation's offset d (the refined position
less the coarse one) lies outside 0 to G, that window left the preamble, and
the sequencer transforms it again in the seed job, at the refined position
with the total CFO removed (Sequencer, Acquisition). The seed job is the
preamble job with symbol 1 in its job. A preamble block of symbol 1 whose
first beat arrives while an integer CFO result with ``ok`` set and a
cross-correlation result with ``ok`` set are both held is the seed block, and
the results stay held. Any other preamble block drops the held results at
its first beat, so the results of a candidate that the sequencer rejected
after its cross-correlation never reach the next candidate's block. The seed walk starts once the preamble block has ended and
both results are held, with d in 0 to G (G of the block's frame context), or
once the seed block has ended, in either case only when the block is in
range or is a half block. It drops the held results in the clock in
which it starts. A block is in range when the FFT's completion, which comes
in the clock in which its last beat leaves the snoop register, has
``done.overrange`` at 0. A half block is one whose job has ``half`` set.
For a seeding block out of range the sequencer issues a half seed job
(Sequencer, Acquisition), a seed job whose block holds the second half of
the seed window twice and has the seed window's spectrum. The walk
therefore waits, with the results held, and seeds from the half block,
with the seed block's m = 0 and t = k B.

The walk keeps the ``done.overrange`` bit of each antenna from the
completion of the block that it seeds from. An antenna counts for the walk
when its bit is 0, and every antenna counts when every bit is set. The walk
first sets the bank's reference exponent E = max of e_a over the antennas
that count. Then for every even column j = 0, 2, .., N/4 and every antenna:

#. k = 3j - C0 and the preamble is read at bin (k + m) mod N, with m the
   integer offset for the first transform and m = 0 for the seed block.
   Because the first window starts exactly at the NCO anchor, the integer
   offset m shifts its spectrum by m bins and adds no phase, so no rotation
   for m is applied. The seed block has the whole offset removed.
#. S = (Y * 23170 + 2^14) >> 15 per component, negated when p[3j/2] = 1
   (Y sqrt(2) (1 - 2p) / 2, rounded half up before the sign).
#. S is aligned with a = e_a - E as in the table above.
#. S is rotated with t = k d for the first transform, and with t = k B,
   B = G/8, for the seed block.
#. S is written to entry 1 of column j when 0 < j < N/4, and for j >= 2 the
   odd column j - 1 gets ((S(j-2) + S(j)) >> 1) per component.

The walk also forms the flatness bit and the frequency level F from the
rotated values S(j) (16 bits per component, the values above). With
w = 1 and w = 2, for every even j from 2w to N/4 - 2w, every antenna that
counts and both components, with r_w = S(j) - ((S(j-2w) + S(j+2w)) >> 1) taken in 18
bits and abs() as magnitude, it sums A_w = sum of abs(r_w) and
B_w = sum of abs(S(j)). Then

  flat = (B_1 > 0 and 2 (L(A_1) - L(B_1)) < -512),
  F = max(2 (L(A_2) - L(B_2)) - 1024, 2 (L(A_1) - L(B_1)) - 768),

the second term taken only when B_1 > 0, and F = 32767 when B_2 = 0,

with L() of Per-symbol report and L(0) = 0. The sums of magnitudes stand
in for the sums of squares, so neither needs a multiplier.

The walk also gives the curvature level V, the power of the second
difference across 24 carriers relative to the channel's, without the
preamble's noise. With a = 2 (L(A_2) - L(B_2)) and b = 2 (L(A_1) - L(B_1)),

  V = min(0, a + S(a - b) + 24) when B_1 > 0, B_2 > 0 and a > b, and
  V = -32768 otherwise,

where S(g) = U[g >> 5] for g < 2048 and 0 for larger g, with
U[i] = round(256 log2(1 - 2^-((32 i + 16)/256))) = -1167, -777, -604, -495,
-418, -358, -311, -273, -241, -214, -190, -170, -153, -137, -124, -112,
-101, -92, -83, -75, -68, -62, -57, -52, -47, -43, -39, -36, -33, -30, -27,
-25, -23, -21, -19, -17, -16, -15, -13, -12, -11, -10, -9, -9, -8, -7, -7,
-6, -6, -5, -5, -4, -4, -4, -3, -3, -3, -3, -2, -2, -2, -2, -2, -2, and the
sums taken in 17 bits. The preamble's noise enters r_1 and r_2 alike, while
the second difference of the channel across 12 carriers is at most a
sixteenth of that across 24, so a - b leaves the noise out and 24
(256 log2(16/15), rounded) restores the part of the curvature that A_1
holds. F, the flatness bit and V are in the bookkeeping when the walk ends.

The walk writes the seed of every antenna, including one that does not
count, whose seed pilots are read as zero once the frame leaves it out. A
half block seeds every antenna, also one whose block of the first seeding
job was in range. The first block is not kept for such an antenna, so its
seed carries 3 dB more noise than that block would have given.

The ramp follows from the timing. The first window starts d samples before
the preamble's useful part (the seed window B samples), so the preamble
carrier k holds the channel times the preamble value times
exp(-j 2 pi k d / N). Rotating by exp(j 2 pi k d / N) moves the seed to a
window that starts at the useful part, which is the reference window of the
pilot memory. Signaling and data
windows start B samples before their useful part and are brought to the same
reference by t = -k (sigma - B) above, so the seed and the pilots meet
without a phase step. Keeping the memory in this reference rather than at
the back-off also takes the ramp of B off the values that frequency
interpolation works on.

Entry 1 of every column holds the seed, and the bookkeeping of the bank is
reset so that the seed stands as the pilot of symbol p - 4 in each pilot
phase p (see Bookkeeping). The seed serves the signaling symbol, whose
columns without a pilot of their own hold it. Data symbols never take the
seed, because a gain step inside the preamble can spoil it.

The walk takes 2 + 2 NA clocks per even column and about 25 more to drain,
about 800 clocks at N = 1024 with two antennas. It injects a value only in
a clock with no FFT beat and none in the next, so the odd-column write can
follow in a free clock. The FFT output of the seeded bank's signaling block
must not start before the walk has ended. An assertion checks this. The
FFT latency from the first input beat to the first output beat (L of
the FFT's Timing section, 287 clocks at N = 256 and 1,055 at N = 1024 in
the default build) is longer than the walk, so the order holds because the
signaling job starts at or after the cross-correlation result, or after the
seed block's completion when there is one (Sequencer, Acquisition).

Estimate stream
---------------

Request
~~~~~~~

A request is taken when the previous stream has left completely and the
reports it depends on are in: for a data symbol with ``time_interp`` other
than 0 the reports up to min(s + 3, L), and otherwise the report of s. The sequencer
asks for a stream only after the FFT of those symbols, so the wait is the
report latency. ``chest_req_ready`` is a flip-flop that rises in the clock
after such a request is presented, except that it stays low from the clock
of a report that forms a candidate of the drift rate (see Drift rate) to the
clock in which the rate has taken it, six clocks in all.
The request captures bank, log2n, guard, s, q, kind, sigma, the bank's E,
the bank's drift rate U (see Drift rate) and ``time_interp``, and the plan
below is formed from the bookkeeping at that moment. A stream therefore
sees U after every report whose ``report_valid`` came before the clock in
which its request is taken.

Choice of time interpolation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A data symbol's stream is formed in one of two modes: linear, which
interpolates the pilots in time as the plan below gives, and none, which
takes the columns of the symbol's own phase and the edges and leaves the
rest to frequency interpolation. ``time_interp`` = 1 forces linear and 0
forces none. With 2 or 3 the unit chooses for every data symbol, once for
both antennas, by comparing the error that linear mode would make on the
span that this symbol actually uses with the error of frequency
interpolation over 12 carriers. The signaling symbol is always formed as
described under Plan.

The bookkeeping of the bank feeds the choice with a flatness bit and two
levels, base-2 logarithms in 1/256 (Q8) formed with L() of Per-symbol
report.

* The flatness bit and the frequency level F are set by the seed walk
  (see Preamble seed). The deviation of the preamble estimate from a
  straight line over 12 carriers, relative to the estimate's own power, is
  the error that frequency interpolation over the pilots of one symbol
  makes at its worst carrier. An echo of relative power p at a delay of tau
  samples gives about p (1 - cos(12 pi tau / N))^2. The bit ``flat`` says
  that it is more than 6 dB (512) below the estimate, which an echo that
  the pilots of one symbol alias does not allow unless it is weak.
  Measured over 12 carriers the deviation holds the preamble's noise in
  full, so F is measured over 24 carriers, where a short echo deviates 16
  times as much and the noise no more, and divided by 16 (less 1024),
  which leaves the noise 12 dB down. An echo longer than about N/48 samples turns too far over 24
  carriers for that scale, so F is at least the 12-carrier deviation
  divided by 8 (less 768). At N = 256 an echo of 8 samples would otherwise
  be underrated by about 17 dB.
* The time level X is kept from the reports (see Per-symbol report). It is
  the power of a carrier's change over four symbol periods relative to the
  power of its pilots, taken as the larger of the change after the common
  phase and the pilots' noise are taken out and the common phase advance
  itself.
* The residual level X_r is kept from the same reports and is the first of
  these alone, the change after the common phase and the noise are taken
  out.

With x = X and x_r = X_r, the plan takes, for every pilot phase p, the
case that linear mode gives (table under Plan) and from it the term e_p:

.. list-table::
   :header-rows: 1

   * - case of phase p in linear mode
     - e_p
   * - interpolation with T_n - T_o = 4, d = s - T_o
     - 2 x + I4[d], I4 = -1748, -1536, -1748 for d = 1, 2, 3
   * - interpolation with T_n - T_o = 8, d = s - T_o
     - 2 x + I8[d], I8 = -1123, -724, -560, -512, -560, -724, -1123 for
       d = 1 .. 7
   * - extrapolation, d = s - T_n
     - 2 x + X3[d], X3 = -1371, -724, -311 for d = 1, 2, 3
   * - backward hold, h = T_n - s
     - x_r + H[min(h, 8)]
   * - forward hold, h = s - t_h >= 1, not bridged
     - x_r + H[min(h, 8)], H = -1024, -512, -212, 0, 165, 300, 413, 512
       for h = 1 .. 8
   * - interpolation with d = 0, forward hold with h = 0, or bridged
     - no term

The tables are round(256 log2(v)) of the squared error of each case on a
channel that turns at a constant rate, relative to the change that the
level X measures: d^2 (D - d)^2 / 1024 for an interpolation over D
symbols, d^2 (d + 4)^2 / 1024 for an extrapolation and h^2 / 16 for a
hold. A linear error term (holds) grows with the level and a quadratic one
with twice the level, so a channel that changes slowly favours
interpolation and penalizes holds far less than fast fading does.

Every hold is turned by the phase correction of Plan, so a common phase
that advances at a steady rate costs a hold nothing, and its term takes
x_r, which leaves the common phase advance out. Interpolated and
extrapolated columns are not turned, so their terms take x. The levels
leave the pilots' noise out, because frequency-only mode carries the noise
of the symbol's own pilots as much as a hold carries that of the pilots it
holds. On a static channel D of Time level is near 0, so x_r lies well
below the pilots' noise and the holds keep linear mode. A residual carrier
offset
raises x through the common phase advance, and the quadratic terms then
give the true error of the unturned columns. An advance of 0.05 rad per
symbol (``cpe`` = 521) gives x = -1202, and at most -2715 (about -32 dB)
for an extrapolation with d = 3.

A further term covers the common phase of single symbols, which holds
correct symbol by symbol but interpolated columns do not. With m the
largest abs(wrap16(``advance[k]`` - ``rate``)) over the k = 0 .. 7 whose
``advance_ok[k]`` is set (0 when none is), sign-extended to 17 bits, the
term is

  e_J = 2 L(m) - 6834,

256 log2(eps^2) for a step of eps radians (6834 is 512 (16 - log2(2 pi)),
rounded). It counts only when some phase has a term. Intercarrier
interference from Doppler turns each symbol by its own small angle, which
grows with the Doppler and with N, and a linear interpolation over four
symbols leaves it in full.

E_t is the largest e_p, or e_J when that is larger, 18 bits signed. The
symbol takes mode none when all of these hold, and linear otherwise:

* the time level is valid (``time_valid``),
* at least one phase has a term,
* the preamble estimate is flat (``freq_flat``),
* F + 256 < E_t.

The flatness bit keeps mode none from a channel whose echoes the pilots of
one symbol cannot resolve. Two equal paths 50 samples apart at N = 512
give a deviation near +0.8 (in log2) over 12 carriers, and an echo 6 dB
down at N/12 about -0.3, so both stay linear at any Doppler. An echo at
N/12 passes the bit from about 12 dB down, and its error in frequency-only
mode (about 4 p) is then near -6 dB. The bit is not set tighter because
intercarrier interference at 1.6 kHz and N = 1024 alone puts the
deviation near -1000. The margin of 256 (a factor of 2) keeps linear mode
where the two errors are close, because linear interpolation averages two
pilots and so carries less noise. The preamble's noise enters the flatness bit, so at a preamble SNR
below about 6 dB every symbol stays in linear mode. An echo near N/6 or
N/3 samples, which only the 1/4 guard allows, turns by a whole cycle over 6
carriers and is not seen, and one near N/24 turns by a whole cycle over 24
carriers, so F misses it and only the flatness bit, which sees it, guards
against it.

The mode is fixed in the plan's first five clocks, before the cases of
the table under Plan are formed, whatever ``time_interp`` is.

The choice was measured against both forced settings on the runs
mer_ti_ci_* of ``make mer-ci`` (16QAM at 20 dB, two antennas, two paths
with an echo of up to 8 samples at -6 to -10 dB, each path Rayleigh-faded
at the given Doppler, pilot-only estimation, 6 frames of 32 data symbols,
one seed per row), on 4684c94 of the pilot estimator's branch. The figures
are the design's post-equalizer MER over the measured frames.

.. list-table::
   :header-rows: 1

   * - N
     - Doppler
     - frequency only
     - linear
     - automatic
   * - 256
     - 0
     - 21.40 dB
     - 21.85 dB
     - 21.85 dB
   * - 256
     - 500 Hz
     - 17.43 dB
     - 19.24 dB
     - 18.83 dB
   * - 256
     - 1.6 kHz
     - 10.31 dB
     - 10.22 dB
     - 10.06 dB
   * - 512
     - 0
     - 21.48 dB
     - 21.75 dB
     - 21.75 dB
   * - 512
     - 500 Hz
     - 17.93 dB
     - 17.65 dB
     - 17.84 dB
   * - 512
     - 1.6 kHz
     - 15.08 dB
     - 7.54 dB
     - 15.08 dB
   * - 1024
     - 0
     - 20.87 dB
     - 21.10 dB
     - 21.09 dB
   * - 1024
     - 500 Hz
     - 17.82 dB
     - 14.11 dB
     - 17.76 dB
   * - 1024
     - 1.6 kHz
     - 9.83 dB
     - -0.41 dB
     - 9.83 dB

The automatic choice is within 0.3 dB of the better forced setting in
every row but N = 256 at 500 Hz, where it is 0.41 dB short. There, on runs
of 7 and 8 symbols of two frames, the frequency level passes an echo whose
frequency-only error is 2 to 5 dB above linear interpolation's, because the
12-carrier deviation is discounted by 8 for the preamble's noise. At
1.6 kHz the N = 256 rows hold 3 frames and the N = 512 rows 5, as the
others lost their headers or most of their symbols with every setting. On
the design review's run mer_dr17_512 (two equal paths 50 samples apart,
N = 512, guard 1/8, 1.6 kHz) the automatic output equals the linear one
beat for beat, and on mer_dr18_1024 (frames of 5 data symbols at N = 1024
and 276 Hz) the automatic choice gives 17.87 dB against 17.87 dB for
frequency only and 15.69 dB for linear.

Plan
~~~~

For each pilot phase p, with n = newest[p] (tag T_n), o the other entry
(tag T_o) and J the jump symbol, the columns of phase p take one of:

.. list-table::
   :header-rows: 1

   * - case
     - condition
     - value of a column
   * - backward hold
     - data symbol, linear mode, T_n > s, entry o is the seed, no
       jump with s < J <= T_n
     - entry n turned by -A(s, T_n)
   * - interpolation
     - linear mode, T_n > s, T_n - T_o <= 8, no jump with
       s < J <= T_n
     - o + ((w (n - o) + 4) >> 3), o turned by the jump angle when its time
       is before J and J <= s
   * - extrapolation
     - data symbol, linear mode, T_n < s <= T_n + 3,
       T_n + 4 > L, neither entry is the seed, T_n - T_o = 4, no jump with
       T_o < J <= s
     - o + ((w (n - o) + 4) >> 3), saturated
   * - forward hold
     - any other case
     - entry h turned by A(t_h, s) and by the jump angle when t_h < J <= s,
       with h = o when T_n > s and h = n otherwise, and t_h its time
   * - bridged
     - a data symbol whose hold falls on the seed, unless the hold of its
       own phase does too
     - no anchor (frequency interpolation spans the column)

For a data symbol, the signaling symbol's pilots count as the seed in this
table when the bank's ``level_step`` is set (see Bookkeeping). The exception
keeps the columns of the symbol's own phase as anchors, so anchors are never
more than four columns apart. The weight w is 2 (s - T_o)
when T_n - T_o = 4 and s - T_o when T_n - T_o = 8, in eighths. It is 10, 12
or 14 for an extrapolation, whose result can leave the 16-bit range and is
saturated. In ordinary operation T_n - T_o = 4 and this is linear
interpolation over the pilot cycle. Around a symbol b marked for its SNR it
gives the rules of the design review: symbols b - 3 .. b - 1 find
T_n = b - 4 and hold it forward, the memory keeps the pilots of b - 4, and
symbols b + 1 .. b + 3 interpolate between b - 4 and b + 4 in eighths.
Around a jump symbol b the symbols b - 3 .. b - 1 hold b - 4 as well (the
jump lies between them and b), while b + 1 .. b + 3 interpolate between b
and b + 4. A data symbol near a frame's end whose next pilot would lie past
L extrapolates the last two pilots of the phase in a straight line, as the
floating-point receiver does, and holds the last pilot forward when the two
are not four symbols apart (a bad symbol between them, or the seed). A data
symbol before the first pilot of a phase holds that pilot backward, because
the pilot after it is still to come when the stream starts. A data symbol
in the mode none uses only the columns of its own phase and the
edges, and the signaling symbol uses every column, its own pilots and the
seed held forward.

The phase correction A(from, to) is the common phase advance between two
symbol times. For a hold of at most 4 symbol periods it is the sum of
``advance[k]`` less b for k = from + 1 .. to when every ``advance_ok[k]`` is
set, and otherwise (to - from) R, where R = newest_cpe[p] for a backward
hold, newest_cpe[q] for a forward hold when symbol s is its own phase's
newest good pilot, and ``rate`` else. The correction is the sum of A and
the jump angle, wrapped to 16 bits.

The bias b corrects the advances, which compare a symbol with the previous
symbol's pilots interpolated over 12 carriers. On a long echo at N = 256 the
interpolation is biased, by about -0.017 rad per symbol for a 6-sample echo
at -6 dB (computed for two static paths), which a hold adds up. The plan
measures b on the last report r (symbol ``reported``, phase r mod 4), whose
rate comes from the same carriers and is unbiased. With t the time of the
other entry of that phase and n = r - t, b = ((sum of ``advance[k]`` for
k = t + 1 .. r) V[n] >> 16) - newest_cpe[r mod 4], when report r is the
newest good pilot of its phase, 1 <= n <= 4, no jump lies in t < J <= r and
every ``advance_ok[k]`` of the sum is set. Otherwise b = 0. The sum is
formed at full width before the product and b is wrapped to 16 bits, as is
each b times the hold's span.

For each phase with a correction other than 0 the plan turns the unit
vector (32767, 0) by the correction with ``lgn_pilot_phasor``, which runs
the rotation of the CORDIC below one micro-rotation per clock, and keeps
the result as the phasor (c_re, c_im). A turned value is

  re = saturate((v_re c_re - v_im c_im + 2^14) >> 15),
  im = saturate((v_re c_im + v_im c_re + 2^14) >> 15).

A phase without a correction is not turned.

Drift turn
~~~~~~~~~~

The correction above is common to all carriers. A sampling-clock offset
also moves every symbol against the one before, which in the reference
window turns carrier k by an angle proportional to k from symbol to symbol
(0.13 rad per symbol period at k = 384, 50 ppm, N = 1024 and guard 1/16).
A value taken from another symbol's pilots is therefore turned by the ramp
that this drift builds up over its age, before the time interpolation.

A stream has a drift turn when it is a data symbol in linear mode and its
captured U is not 0. For each phase p the plan forms, for the entry that
the table above names first (n for a backward hold, the held entry h for a
forward hold, o for interpolation and extrapolation) and for the entry n of
an interpolation or extrapolation,

  G = U (s - t), taken modulo 2^26,

with t the entry's time (its tag, or -1 for the seed) and s - t as 10 bits
signed. G is 0 for an entry that the case does not use. For an anchor
column j with k = 3 j - C0 (11 bits signed), each of the two values is
rotated by

  theta = ((k G + 2^9) >> 10) taken to 16 bits,

k G taken modulo 2^26, with the CORDIC below: the first entry after its
common turn, the second as read. The edge columns take theta = 0. In a
stream with a drift turn every anchor value goes through the CORDIC, also
when theta = 0, where the result can differ from the input by a few LSB.
The time interpolation then works on the two rotated values as the table
gives. In a stream without a drift turn no value is rotated.

A hold is then turned by the drift over its span, and for an interpolation
or extrapolation the two entries are both brought to symbol s before the
straight line, so a pure drift is interpolated and extrapolated without
error. The signaling symbol and the first four data symbols are never
turned, because their streams come before the frame has a rate. At 50 ppm
and N = 1024 this leaves 0.13 rad at the outermost carrier where the
signaling symbol holds the seed, and up to 0.38 rad in the backward holds
of data symbols 1 to 3.

The anchor path has one pipelined CORDIC per antenna. The first value of a
column enters it in the clock after the common turn and the second value in
the next clock, so in a stream with a drift turn the anchor walk issues a
column at most every second clock. Linear mode needs one column every three
clocks at full rate, so the stream keeps its rate.

Frequency interpolation
~~~~~~~~~~~~~~~~~~~~~~~

Columns 0 and N/4 and every column that is not bridged are anchors. Between
two consecutive anchors jl < jr the carriers c = 3 jl + o,
o = 0 .. 3 (jr - jl) - 1, get

  h = (hl 2^14 + W[w] (hr - hl) + 2^13) >> 14, w = 36 o / (3 (jr - jl)),

with W[w] = round(w 2^14 / 36) for w = 0 .. 35 (0, 455, 910, 1365, ..,
15929). Carrier K - 1 takes the value of anchor N/4. The edge pilots make
extrapolation unnecessary.

Output
~~~~~~

Each value is rotated to the symbol's own window with t = k (sigma - B),
k = c - C0, and placed in the output queue (24 beats and a head register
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
     - 1 when c = 0, c = K - 1 or c mod 12 = 3q
   * - ``last``
     - 1 for c = K - 1

The stream runs at one carrier per clock while ``chest_ready`` is high and
stalls with it. The first beat is presented 61 to 64 clocks after the
request is taken (the bias sum takes one clock per advance), about 20
clocks later for each phase that the plan turns, and about 20 clocks later in a
stream with a drift turn. Pilot writes of a later
FFT block can take a memory clock, which delays the stream by at most that
clock. An assertion flags a stream in progress that presents no beat for
16 N_MAX clocks, so a stream that stops short of carrier K - 1 is caught in
the unit rather than as a pass that never ends.

The stream of symbol s reads the pilots of symbols up to s + 3. The FFT of
symbol s + 4 must not start its output before the stream of s has ended,
which the four-slot symbol buffer gives, because the slot of s is freed
only after its final pass.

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
the edges, in two passes. At walk position i it takes, per antenna, new(i)
from the entry the symbol was written to, old(i) from the other entry (the
newest good pilot of the phase, at time t_old), and in the first pass
nb(i) from column j - 1 in entry newest[q - 1], the newest good pilot of
the previous phase (at time t_ref, normally symbol s - 1). With conj the
complex conjugate and all sums over both antennas unless noted:

.. list-table::
   :header-rows: 1

   * - sum
     - pass
     - terms
   * - C
     - 1
     - new(i) conj(old(i)), every i
   * - S
     - 1
     - new(i) conj(new(i-1)), i >= 1
   * - D
     - 1
     - new(i-1) conj(g(i-1)), i >= 1 and j(i) >= 6, with
       g(i-1) = nb(i-1) + ((nb(i) - nb(i-1)) >> 2) per component, the
       previous symbol's pilots interpolated to the carriers of new(i-1)
   * - R_a (per antenna)
     - 2
     - abs(r)^2 with r = new(i-1) - ((u(i-2) + d(i)) >> 1) per component,
       i >= 2
   * - T_a (per antenna)
     - 2
     - abs(t)^2 with t = new(i-1) - o(i-1) per component, i >= 2
   * - Q_a (per antenna)
     - 2
     - abs(new(i-1))^2, i >= 2

Between the passes the angles of S and of C are taken and turned into the
phasors c and v by ``lgn_pilot_phasor`` as in the stream's plan, one after
the other. In the second pass d(i) = new(i) conj(c) and u(i) = new(i) c,
each rounded as (x + 2^14) >> 15, turn the neighbours of new(i-1) by the
symbol's own slope towards it, so a delay of the channel or of the symbol
against its window does not enter the residual. In the same way
o(i) = old(i) v turns the older pilot of the carrier by the measured
advance, so the common phase change since then does not enter the residual
across time. Sums are 44 bits. One complex product is formed per clock
from two narrow products and their sum, the two partial products of each
part are added over two clocks (low half, then high half with the carry),
and the result is accumulated in two halves in the same way. Per walk
position the second pass forms d, u and o of each antenna, then the terms
of T and Q, then after max(0, 5 - 3 NA) idle clocks the terms of R, because
a turned value is ready six clocks after its product is started. The
clock of the report is given under Report timing below.

S and C are normalized and their angles taken between the passes, and D
after the second pass, by ``lgn_pilot_vector``, which runs the vectoring of
the CORDIC below one micro-rotation per clock. With b the
index of the highest set bit of (re or im), where a negative part is first
inverted bit by bit, both parts are shifted right by max(0, b - 14) and
kept to 16 bits.

.. list-table:: Report fields
   :header-rows: 1

   * - field
     - value
   * - ``sym``, ``slot``
     - of the FFT job
   * - ``cpe``
     - ((angle of C - J_old) x V[span]) >> 16, with span = s - t_old
       clamped to 1 .. 16, V[span] = round(2^16 / span) (V[16] for larger
       spans), and J_old the jump angle when t_old < ``jump_sym`` <= s, else
       0. It is the phase advance per symbol period since the same
       carriers' previous good pilots, normally four periods back, or
       s + 1 periods back at the preamble for s < 4, positive when the phase
       advanced. It is unambiguous while the advance over the span stays
       within pi.
   * - ``slope``
     - angle of S, the phase advance per 12 carriers across the symbol's
       pilots in the reference window. A window that starts late by delta
       samples against the useful part gives 2 pi 12 delta / N.
   * - ``noise_var[a]``
     - min(65535, (min(R_a >> 8, 2^24 - 1) NV) >> 16), or with T_a and NT
       in place of R_a and NV when the antennas take the residual across time
       (below). The unit is 256 LSB^2 of ``h`` at the bank's exponent E,
       for the noise variance per carrier of the FFT data (complex, both
       components). It is 65535 for an antenna whose block has a gap while
       the symbol is not lost (see Quality mark).
   * - ``snr``
     - dB in Q8.8 (1/256 dB) of the sum over antennas of Q_a / R_a, below
   * - ``bad``
     - 1 when the symbol is low, gapped, jumped or moved (see Quality mark
       below)
   * - ``jump``
     - 1 when the symbol jumped

The step is the common phase change since the previous symbol against the
prediction of the tracking loop,

  step = (angle of D - J_ref) - span_ref x ``rate``,

with span_ref = s - t_ref clamped to 0 .. 31, J_ref the jump angle when
t_ref < ``jump_sym`` <= s, and ``rate`` the ``cpe`` of the last good
report, the advance per symbol that the loop has not yet taken out. The
advance kept for the stream is angle of D - J_ref, or span_ref x ``rate``
for a jump, and it is valid when span_ref = 1, the symbol is neither low,
gapped nor moved, and its pilots are not kept out (see Quality mark). A deep fade or a switched-off input on one antenna leaves the
other antenna's ratio in the sum, so it sets no mark. The signaling
symbol's step is measured against the seed and never sets ``jump``.

The antennas take the residual across time where it is well below the one
across the carriers. With the logarithm L below, every antenna takes T_a
when L(T_a) - 106 + 256 < L(R_a) holds for every antenna of the build that
the frame does not leave out, and every antenna takes R_a otherwise, so
that the combining weights of the antennas come from one kind of estimate. The constant 106 is
256 log2(4/3), because t holds the noise of two pilots and r 3/2 of one, and
the margin of 256 (a factor of 2) keeps two estimates of plain noise from
biasing the level low by taking their minimum. The residual across
carriers also holds the curvature of the channel over 24 carriers, which
dominates at N = 256 with a long echo (7 samples turn the echo by 2 rad
from one pilot to the next). The residual across time also holds the
change of the channel over the span since the older pilot, which
dominates under fast fading. Each choice therefore keeps the estimate
that the channel disturbs less.

The SNR follows from logarithms. L(x) = 256 e + T[f], with e the index of
the highest set bit of x, f the four bits below it ((16 x) >> e, low four
bits) and T[f] = round(256 log2(1 + f/16)) = 0, 22, 44, 63, 82, 100, 118,
134, 150, 165, 179, 193, 207, 220, 232, 244. Per antenna with Q_a > 0,
l_a = L(Q_a) - L(R_a), or L(Q_a) - (L(T_a) - 106) when the antennas take
T_a. With two such antennas, h = max(l_0, l_1),
g = abs(l_0 - l_1) and l = h + A[g >> 5] when g < 2048, else h, where
A[i] = round(256 log2(1 + 2^-((32 i + 16)/256))) = 248, 233, 218, 204,
191, 178, 166, 155, 144, 134, 125, 116, 108, 100, 93, 86, 79, 73, 68, 63,
58, 53, 49, 45, 42, 38, 35, 33, 30, 28, 25, 23, 21, 20, 18, 17, 15, 14, 13,
12, 11, 10, 9, 8, 8, 7, 7, 6, 5, 5, 5, 4, 4, 4, 3, 3, 3, 3, 2, 2, 2, 2, 2, 2.
With one, l = l_a. Then ``snr`` is 65535 when some antenna has Q_a > 0 and
R_a = 0, 0 when no antenna has Q_a > 0, and otherwise
min(65535, max(0, ((l - 63) 771 + 128) >> 8)), signed throughout, where
R_a = 0 stands for the chosen residual being 0. The
constant 63 is 256 log2(32/27) and 771 is 256 x 10 log10(2), rounded.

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

The factor 32/27 undoes the noise gain of the residual across carriers
(the 3/4 scale and the second difference). NT = round(2^16 8 / (9 n)) does
the same for the residual across time (the 3/4 scale and two pilots).

.. list-table:: NT
   :header-rows: 1

   * - N
     - q = 0
     - q = 1, 2, 3
   * - 64
     - 58254
     - 29127
   * - 128
     - 11651
     - 9709
   * - 256
     - 4481
     - 4161
   * - 512
     - 2009
     - 1942
   * - 1024
     - 955
     - 940

Both residuals are raised by the channel where neither is clean. For the
first symbols of a frame the older pilot is the seed, whose odd columns are
interpolated between even ones and which a coarse timing error beyond the
guard spoils, so on a long echo at N = 256 the level of those symbols can
still be several dB too high.

Time level
~~~~~~~~~~

Each report also gives two levels for the choice of time interpolation.
With a* = 1 when the build has two antennas and L(Q_1) > L(Q_0), else 0
(the stronger antenna), the curvature of the report's own pilots is taken
out of R_a* as it stands in V of the report's bank,

  C = (Q_a* K[f >> 4]) >> (4 - e), with V = 256 e + f and 0 <= f < 256,
  K[i] = round(16 x 2^((16 i + 8)/256)) = 16, 17, 18, 19, 19, 20, 21, 22,
  23, 24, 25, 26, 27, 29, 30, 31,

  R' = max(0, R_a* - C),

and with D = 3 T_a* - 4 R', taken exactly as a signed value, the residual
level and the time level are

  x_r = max(L(D) - 406, L(T_a*) - 2048) - L(Q_a*), the first term taken
  only when D > 0,

  x = max(x_r, 2 L(abs(``cpe``)) - 5810),

both 16 bits signed, with L(0) = 0 and abs() of ``cpe`` sign-extended to 17
bits. V = -32768 gives C = 0. The residual t of T holds the change of the
channel over the four periods after the measured advance is taken out,
together with the noise of two pilots, and the residual r of R holds the
noise of 3/2 pilots and the curvature of the channel across 24 carriers. R'
keeps the noise alone while the channel's curvature has the shape that the
preamble measured, so D is near three times the change, and the noise
leaves it (406 is round(256 log2(3))). Without C, the curvature would cancel
the change wherever 3 times the change lies below 4 times the curvature,
which on a 3-sample echo at -7 dB and N = 256 covers the whole range in
which a hold of 3 to 6 periods loses against frequency-only mode. Where
the curvature of a faded echo has drifted from the preamble's, D errs by
4 times the difference, low when the echo has grown, and where the change
lies below the noise the single report's D can fall to 0 or below. The second term of x_r (T 24 dB down) keeps the level of such a
report from falling without bound, so the half steps of the bookkeeping
stay short. The second term of x is 256 log2(phi^2) for the common phase advance phi
over four symbol periods, in radians (5810 is 512 (14 - log2(2 pi)),
rounded), because interpolated columns are not turned for the common
phase and a fast-fading channel turns them by a large angle that the
residual across time, taken after the advance, does not see. The report qualifies for the time level of its bank when the
symbol is good and its pilots are not kept out (see Quality mark), its older pilot is four periods back
(t_old = s - 4) and is not the seed (nor, for a data symbol, the signaling
pilots of a bank whose ``level_step`` is set), no jump lies in
t_old < J <= s, and
Q_a* > 0. The bookkeeping then takes x and x_r as given under
Bookkeeping. On a static channel x_r therefore sits well below the pilots'
noise level, and under fading it rises with the Doppler. A single report's
D spreads by about 1.4 / sqrt(n) of 3 T_a* on a static channel, n being the
number of residuals (NV below), so at N = 256 a report can still give x_r
within about 4 dB of the noise, and the half steps of the bookkeeping
average it with the reports around it.

Quality mark
~~~~~~~~~~~~

The mark of symbol s uses three registers of the unit, one of each for all
banks: the recent SNR Y (16 bits, Q8.8 dB), the mean step M (16 bits,
unsigned, in the angle unit of 2^16 per turn) and the reference slope P
(16 bits, signed) with its flag K. ``rst_n`` sets all four to 0, and
``clear`` sets Y, M and K to 0 and keeps P. With abs() taken of the 16-bit
value sign-extended to 17 bits (so abs(-32768) = 32768) and every compare
unsigned and strict as written:

.. list-table::
   :header-rows: 1

   * - term
     - value
   * - drop level
     - min(B, C), with B = Y - 3840 when Y > 3840, else 0 (3840 is 15 dB),
       and C = 0 when ``snr_low`` = 0, 65535 when ``snr_low`` > 62463,
       else ``snr_low`` + 3072 (12 dB)
   * - low
     - ``snr`` < ``snr_low``, or s >= 1 and ``snr`` < drop level
   * - lost
     - some antenna carries signal and every antenna that carries signal
       has its gap flag set (below)
   * - gapped
     - s >= 1, not low, and either lost, or s <= 3 and the signaling
       symbol of the bank was lost
   * - jump limit
     - 8 M when 8 M > ``phase_jump``, else ``phase_jump`` (19 bits)
   * - jumped
     - s >= 1, not low, not gapped, and abs(step) > jump limit
   * - moved
     - s >= 1, K = 1, not low, not gapped, and abs(wrap16(``slope`` - P)) >
       ``phase_jump``
   * - good
     - not low, not gapped, not jumped and not moved

The gap flags of a symbol are ``done.gap`` of its FFT job (FFT, Gap
check), taken when ``fft_done_valid`` is high and kept per slot until the
symbol's report. They arrive one clock after the block's last beat, before
its mark leaves the write pipeline. An antenna a carries signal when
Q_a > 0 and, in a two-antenna build with Q_0 > 0 and Q_1 > 0, when also
l_a > h - 1021, with l_a and h as in Per-symbol report (1021 is
256 log2(10^1.2), 12 dB). An antenna in a deep null therefore neither sets
nor blocks the mark. The report of the signaling symbol (s = 0) records
whether it was lost in a flag of its bank, which the reports of data
symbols 1 to 3 read, because their holds and interpolations reach the
signaling symbol's pilots. The signaling symbol's own mark does not take
the flag, since its header carries its own check. The flag is cleared by
``rst_n`` and ``clear``.

When the symbol is not lost, an antenna whose gap flag is set reports
``noise_var`` 65535, so the combining gives its samples the least weight it
can in the first pass and in every later one, whose variance starts from
the reported one. A symbol with a gap on one antenna while another antenna
carries signal is therefore sent as data, combined from the other antennas
in effect. Its ``snr`` is that of every antenna. A lost
symbol keeps the measured variances, because a data symbol is erased
anyway and the signaling symbol's soft values keep their scale for the
header decoder.

The pilots of a symbol in which some antenna with Q_a > 0 has its gap flag
set are kept out of every estimate, whether the symbol is lost or not. The
12 dB condition of carrying signal does not apply here, because the gap
lowers l_a of the gapped antenna itself. A gap spoils the pilots of its antenna by far more than the noise
variance of the other symbols shows (100 zeros in a block at N = 256 leave
an error only about 4 dB below the channel's power), and the combining
would weigh that error in every symbol that holds or interpolates from
them. Such a report does not
set newest[q], newest_cpe[q] or ``rate`` (see Bookkeeping), its
``advance_ok[s mod 8]`` is 0, and it does not qualify for the time level.
Its own estimate and those of its neighbours hold or interpolate from the
other pilots of phase q, as for a low symbol. Its mark and its data are as
above, and the report leaves the unit as it would without the rule. A
signaling symbol kept out leaves the seed as the newest entry of phase 0,
so data symbols 1 to 3 read phase 0 as they do after a low signaling
symbol.

The registers are updated when the report is made, from the values of
this report:

* Y: at s = 0, Y = ``snr``. At s >= 1 with ``snr`` >= ``snr_low``,
  Y = Y + ((``snr`` - Y) >>> 2), the difference taken as a 17-bit signed
  value and the shift arithmetic (rounding towards minus infinity).
* M: at s = 0, M = 0. At s >= 1 when good, with e = abs(step) - M as an
  18-bit signed value, M = M + (e >>> 1) when e >= 0 and M + (e >>> 4)
  when e < 0, both arithmetic shifts.
* P and K: at s = 0, or while K = 0, P = ``slope`` and K = 1 when not low,
  else 0. At s >= 1 with K = 1, P = ``slope`` when good.

The bookkeeping and the delay tracking take a moved symbol as a bad one
that did not jump: its pilots do not become the newest entry, ``rate`` is
not updated, and the delay tracking skips it.

Report timing
~~~~~~~~~~~~~

The clock of every report follows from the FFT output. Each beat of a
signaling or data block that is a pilot of columns 1 to N/4 - 1 (the
pilots kept in the pilot memory, not the edges) is written to its bank 26
clocks after the clock in which it is presented. The block's mark leaves
the write pipeline 25 clocks after the block's last beat (the last beat of
the last antenna). The walk of the symbol starts in that clock g when no
walk is running. Otherwise the symbol waits in a queue of four marks, and
the walk of the oldest waiting mark starts in the clock in which the running
walk's ``report_valid`` is high.

A walk can take longer than an FFT block (up to about 530 clocks against 512 at
N = 256 with two antennas, and about 390 against 256 with one), so marks
pile up when blocks arrive back to back. The queue depth therefore follows
from the symbol buffer and not from the walk time. A signaling or data
symbol keeps its slot until its final pass or, at or past a cut, until its
FFT is done and its report is in (see the sequencer document, Pass
scheduling), and a pass waits for the symbol's report, so at most four marks
are outstanding and one of them is in the walk. The fourth entry is spare.
An assertion checks that a mark never meets a full queue.

The walk presents one read at a time and presents it again in every
following clock until it is granted. A read is refused in exactly the
clocks in which a pilot of the same bank is written, and granted in every
other clock, because the estimate stream gives way to it. With n_c walk
positions (N/16 - 1 when q = 0, else N/16) and
X = 2 + 6 NA + max(0, 5 - 3 NA):

#. First pass. The column read of position 0 is presented from clock
   g + 1. When the column read of a position is granted in clock a, the
   read of column j - 1 is presented from clock a + 2. When that read is
   granted in clock b, the next position's column read is presented from
   clock b + 2 + 3 NA.
#. Second pass. Its first column read is presented 81 clocks after the
   clock b + 2 + 3 NA of the last position. When a column read is granted
   in clock a, the next position's is presented from clock a + X.
#. ``report_valid`` is high 32 clocks after the clock a + X of the last
   position.

Without a refused read the report is therefore high in clock
g + 114 + n_c (4 + 3 NA + X), and every refused read delays it by one
clock. The seed walk writes only the bank of a frame whose own walks have
not started, so it never meets a report walk. A clear ends the walk and
empties the queue. The unit testbench prints the longest time from the last
beat of a block to its report, which was 534, 924 and 1,703 clocks at
N = 256, 512 and 1024 with two antennas (``make test
ONLY=unit.pilot_estimator``).

Window moves
------------

``lgn_pilot_timing`` follows the delay of the symbols against their
nominal place from the reports. The first good report of a frame (the
signaling symbol, or the first good one after it) sets the reference slope
S0 and clears the estimate and the request count. Each later good report
gives the delay in 1/256 sample,

  delay = -((slope - S0) x 5461) >> (24 - log2n),

5461 being 2^16 / 12 rounded and slope - S0 wrapped to 16 bits, and the
estimate follows it as estimate += (delay - estimate) >> 3. The delay, the
estimate and their difference are 16-bit signed values. With M the number
of requests made in the frame (later counted +1, earlier -1), a report of a
data symbol s with s + 4 <= L requests a move later when estimate - 256 M >
128 and earlier when it is below -128, and counts it. The value estimate - 256 M is
formed in 16 bits, with 256 M wrapped to 16 bits. The stored pilots carry
no window shift, so the slope and the estimate do not see the moves and a
request that takes effect some symbols later does not disturb the loop.
Bad symbols are skipped. The delay tracking and the drift rate below take
a symbol past its bank's cut (see Bookkeeping) as a bad one.

A request comes at most once per report. ``window_move_valid`` is high in
the sixth clock after ``report_valid`` (report in clock t, request in clock
t + 6) at every size, and a clear in clocks t to t + 5 drops it. The
sequencer applies a request from its next FFT job of the frame on.

Drift rate
~~~~~~~~~~

The same unit measures the drift rate U of the Drift turn, one value per
bank, from the change of the slope since the frame's reference. U is 24
bits signed, in 1/1024 of an angle LSB per carrier and symbol period. The
reference report also sets the reference symbol s0 and forgets the
previous candidate. A later good report of symbol s with n = s - s0 (8
bits) a power of two 2^l, l = 1 .. 7, forms the candidate

  R = (c x 5461 + 2^(5 + l)) >> (6 + l), taken to 24 bits,

with c = wrap16(``slope`` - S0) and the product 31 bits signed, so R is
c / (12 n) per carrier. A candidate agrees when a previous candidate of the
frame exists and abs(R - R_prev) <= abs(R) >> 2 (abs() of 25-bit values).
A candidate of span 4 or more becomes U of the report's bank when it
agrees, the previous candidate agreed too and 512 <= abs(R) < 5120, and
sets U of the bank to 0 otherwise. Every candidate, that of span 2
included, then becomes R_prev. The candidate of span 2 never agrees, so the
first rate is that of span 8, which needs the candidates of spans 2, 4 and
8 in a line. The seed walk of a bank sets U of the bank to 0 in the
clock it starts, so a frame never uses the rate of an earlier one. U takes
a report six clocks after its ``report_valid``.

The bound of 5120 is 5 angle LSB per carrier and symbol period, about
72 ppm at guard 1/16 and 61 ppm at 1/4, so a 50 ppm offset passes at every
guard. The floor of 512 (about 7 ppm) keeps the slope's noise on a channel
without an offset from sending streams the longer way for a turn of a few
LSB. At 7 ppm and N = 1024 a hold of three symbols keeps 0.05 rad at the
outermost carrier.

The agreement over three spans keeps a channel whose mean delay wanders
under fading from turning the pilots, because a steady drift gives the same
rate over every span and a wander seldom does over three. Over four symbols
a slow wander can look like a drift: with agreement over two spans, two
frames of 5 symbols in mer_dr18_1024_ti1 (276 Hz, no clock offset) took a
rate and lost 3.5 dB. A frame of fewer than 8 data symbols is therefore
never turned, and nor are the first four data symbols of any frame, whose
streams come before the report of span 8. Spans that are multiples of four
compare reports of the same pilot phase, so a static echo, whose slope
depends on the pilot offset, does not enter the rate. The candidate of span
2 compares two phases, so on a long static echo it can keep the rate of
span 8 out, and the rate then starts at span 16.

U is kept per bank and cleared by the seed walk, so the rate that a stream
captures never depends on report timing. The reports of a new frame can
come while the last streams of the frame before are still to be
requested, and those read their own bank. A rate needs the report of
s0 + 8, which cannot come before the stream of any symbol up to s0 + 4
because of the four slots of the symbol buffer, and a data stream in linear
mode waits for the reports up to min(s + 3, L).

Clear and reset
---------------

``rst_n`` resets every control flop, the bookkeeping and the drift rates.
``clear`` returns the write pipeline, the seed walk, the stream and its
plan, the report walk and the delay tracking to idle within one clock,
sets the drift rates to 0, forgets the previous candidate, drops ``chest_valid``, any
report in progress and any window move request, and forgets the preamble
and the CFO and timing results. The pilot memories, edge store, reference
exponents and bookkeeping keep their contents, which the next frame's seed
and pilots overwrite before any stream reads them. A reset also sets the
reference exponents to 0. ``chest_req_ready`` is low while ``rst_n`` is low
or ``clear`` is high, and rises in the second clock after either ends when
a request is presented.

Registers
---------

The memories hold the pilots (2 banks of N_MAX/4 x 128 bits) and the
preamble (N_MAX/2 x 64 bits) in macros. The 14,448 registers of the default
build hold the following, counted in a synthesis of the unit alone at the
slow corner. The unit had 10,589 before the quality mark, the bookkeeping,
the phase corrections, the second report pass, the delay tracking and the
pipeline stages that keep every step within one clock.

.. list-table::
   :header-rows: 1

   * - group
     - registers
     - contents
   * - output queue
     - 1,900
     - 24 beats of two estimates and a carrier tag, and the head register
       that drives the port. The queue takes every beat in flight between
       the weighting and the queue when ``chest_ready`` falls, which is 23
       at full rate, so no beat is lost and no bubble appears.
   * - output rotators
     - 2,196
     - the 18 stages of the window ramp, one pipelined CORDIC per antenna
   * - write rotator
     - 1,321
     - the 18 stages of the stored pilots' ramp with each value's target
   * - edge pilots
     - 1,024
     - carriers 0 and K - 1 of 4 symbols, both sides, two antennas, two
       banks
   * - anchor path
     - 2,612
     - column read, entry choice, the turn of held pilots (byte products,
       products, rounding), time weights, anchor queue of 4, the left and
       right anchors and the frequency weighting
   * - report
     - 3,100
     - walk state and column values (about 800), the product pipeline and
       its two sums (about 800), ten accumulators (450), the slope's phasor
       rotator (231), the iterative vectoring (64), the log, SNR,
       noise and angle stages and the report register
   * - write pipeline
     - 932
     - snoop and decoded beat, scale, sign, alignment and their job
       fields, seed walk values, the registered memory write
   * - bookkeeping
     - 652
     - the fields of Bookkeeping for two banks
   * - plan
     - 569
     - the four phase plans with their phasors, spans, rates and sums, and
       the plan's phasor rotator
   * - delay tracking and reference exponents
     - 142
     - the fields of Window moves and E of both banks

These counts were taken before the frame-end extrapolation, the bias of
the advances and the residual across time were added, and before the
report's operands were widened to 18 bits. Counted from the RTL, these add
about 490 registers to the report (the turned older pilots, the phasors v
and c, two accumulators, the log and choice stages, and about 60 for the
wider operands, products and sums) and about 160 to the plan and the
anchor path (the bias sum, its product and the wider time weights), and no
synthesis has counted them yet.

The drift turn adds about 3,600 registers at two antennas, counted from the
RTL: the anchor path's two CORDICs (about 2,200), the anchor queue grown from
4 to 12 entries (about 580, because the credit loop is 20 clocks longer),
the angle products, the second value and the turned first value (about
350), the plan's G of four phases and two entries with their ages and the
captured U (about 320) and the drift rate with its candidates (about 140).
A synthesis of the unit alone at the slow corner counted 20,264 registers
for the whole unit with the drift turn and the pipeline stages that followed
it, against 14,448 in the table above.

The choice of time interpolation adds about 1,350 registers, counted from
the RTL: the flatness walk's four previous values per antenna, its terms
and four sums (about 650), the plan's four error terms, the three levels of
both banks' bookkeeping, the report's rotation and residual levels, and
per antenna the curvature C with its partial products, R' and the
difference D with its logarithm. No
synthesis has counted them yet.

The angles of the report, three per symbol, go through one iterative
vectoring stage in place of an 18-stage pipeline, which saves about 640
registers. The rotators of the write path and of the stream must stay
pipelined, because they take one value per clock, and the output queue is
as short as the credit loop allows. None of these
arrays fits a macro, as the smallest macro holds 64 words and none has a
read and a write port. The reduced build holds its pilot memory banks and
preamble store in macros as well.

Verification
------------

The unit testbench (``dv/unit/pilot_estimator``) builds FFT output blocks
from a channel model (flat, two-path, common Doppler phase per symbol,
Gaussian noise, symbols of noise alone, a common phase jump, a gain per
antenna and a delay that drifts from symbol to symbol), with the preamble
shifted by m bins and ramped by the timing offset d, and the symbols ramped
by their back-off and window shift. A reference model written from this
document follows the same beats and predicts every stream, every report
with its marks, the bookkeeping and every window move request bit-exactly.
It also predicts the clock of every report from the FFT beats as Report
timing gives it, and fails when a report comes in another clock. Every beat is also compared with the true channel, and the reports with the
true phase advance, the flat channel's zero slope, and the injected noise
variance and SNR averaged over a frame.

.. list-table::
   :header-rows: 1

   * - case
     - checks
   * - flat channel, N = 256, m = 2, d = 3, bank 0
     - streams of symbols 0 to 6, reports
   * - two paths, m = -4, d = -2, bank 1, block exponents changing per
       symbol and antenna
     - streams, alignment
   * - flat channel, N = 256, m = 2, d = 3, bank 0, the preamble block noise
       and out of range, then a half block
     - no seed walk before the half block, streams seeded from the half
       block, reports
   * - two paths, N = 256, guard 1/8, m = -4, d = -2, bank 1, the seed
       block noise and out of range, then a half block
     - no seed walk before the half block, streams
   * - N = N_MAX, Doppler 0.02 rad per symbol, m = 2, d = 5, window shifts
       0, +1, -2
     - streams across shift changes, the held symbols of the frame's end
       against the channel, cpe
   * - a frame's last three symbols streamed while the next frame's
       preamble, seed and signaling pilots arrive, then the next frame with
       time interpolation off
     - the two banks, both anchor modes
   * - clear after 40 beats of a stalled stream
     - valid dropped, a request taken in the second clock after the clear,
       the stream complete
   * - clear in the seed walk, then a whole frame on the same bank
     - a new seed after the clear
   * - reset in a stream and in a report walk
     - outputs quiet in reset, a request taken in the second clock after
       it, a whole frame after it
   * - six random frames (size, guard, L, m, d, window shifts, block
       exponents from -1 to 1, one to three paths, Doppler, TIME_INTERP 0,
       1 or 2)
     - streams
   * - TIME_INTERP 2, N = N_MAX, two static paths 1 sample apart, noise
       at 40 dB
     - every data symbol from 4 to L - 3 linear (the others may hold or
       extrapolate and choose either mode)
   * - the same with the two paths turning by +0.35 and -0.35 rad per
       symbol
     - frequency only chosen, streams against the model
   * - the same with two equal paths N/8 apart, guard 1/8, ``snr_low`` 0
       and ``phase_jump`` at its largest
     - no symbol chooses frequency only
   * - a frame cut at symbol 6, N = 256, two paths, with symbols 3 to 5
       streamed after the report of symbol 6
     - streams against the model, which keeps the pilots of symbol 6 out
   * - noise at 26 dB, 15 data symbols, N = N_MAX
     - mean noise variance within 30%, mean SNR of the combination within
       1.5 dB
   * - the same at N = 256 on a second path 7 samples late
     - the same limits, met through the residual across time
   * - symbol 6 of noise alone, then symbols 6 and 7, two paths, N = 256
     - those symbols marked bad and no other, the neighbours against the
       channel
   * - a signaling symbol and data symbol 1 of noise alone, L = 2, time
       interpolation on and off
     - both marked bad, every stream whole
   * - the same with ``snr_low`` 0 and ``phase_jump`` at its largest
     - no mark
   * - a quarter-turn phase jump from symbol 6, then ``phase_jump`` at its
       largest
     - symbol 6 marked bad with ``jump`` and no other, the neighbours
       against the channel; no mark
   * - antenna 1 30 dB down, then switched off, noise at 30 dB
     - no mark
   * - noisy pilots at full scale (data exponents one above the
       preamble's, noise at 4 dB), two paths, Doppler 0.3 rad per symbol,
       ``snr_low`` 0 and ``phase_jump`` at its largest
     - reports against the model where residual terms exceed 17 bits (the
       run fails when none does)
   * - a delay drifting by +0.05 and by -0.05 sample per symbol over 44
       symbols, each window following the unit's own requests
     - the requests (two, with the drift) against the model, the
       interpolated symbols against the channel across the moves (the
       drift lies beyond the rate's bound, so no pilot is turned)
   * - a clock offset of +50 and -50 ppm (0.0136 sample per symbol) over
       44 symbols at N = 256
     - drift rates taken (the run fails when none is), every data symbol
       from 5 on, the held and extrapolated ones included, against the
       channel

When the first preamble window starts outside 0 .. G samples before the
useful part, the testbench sends the seed block after both results, with no
integer shift and the back-off as its ramp. A half block is sent the same
way. Every block is completed on ``fft_done_valid`` one clock after its last
beat, as the FFT does, with ``done.overrange`` set only for a spoilt block. The testbench counts the pilot
phases that its model extrapolates at a frame's end and the holds whose turn takes out a bias of the advances, and
fails when either count is 0. Against the true channel it
allows 1.9 times the usual error in the last three symbols of a frame with
time interpolation, the noise gain of the extrapolation. The stream is taken with 70%
random ready, and FFT beats come with random
idle clocks. Streams overlap the FFT blocks that the sequencer lets them
meet: the signaling stream runs while symbol 1 arrives, and with time
interpolation off the stream of symbol s runs while symbol s + 1 arrives.
The testbench passes at the default build (two antennas, N_MAX 1024), at one
antenna with N_MAX 256 and IN_W 10, at N_MAX 512, and from a random start
state of the unit.

The unit testbench drives no FFT completion, so its gap flags stay clear.
The gapped term, the carry from the signaling symbol and the variance of a
flagged antenna are checked by the top-level gap and zeros runs
(``top.gap_*``, ``top.zeros_place_*``, ``top.chest_zeros_window_end_*``),
on their erasures and bit errors alone until the transaction model follows
them.
