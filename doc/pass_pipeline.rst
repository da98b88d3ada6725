Pass pipeline
=============

The pass pipeline turns the carriers of one symbol-buffer slot into soft
bits. It takes a pass request from the sequencer, streams every active
carrier of the symbol at one carrier per clock with its channel estimate,
combines the antennas, equalizes, and computes max-log LLRs. The final pass
of a data symbol sends one beat per data carrier to the output unit, and the
final pass of the signaling symbol sends one soft value per data carrier to
the header decoder. Every other pass writes the channel estimate for the
next pass into the channel-estimate memory.

The pipeline is built from these modules, with the constants of the demapper in the package ``lgn_demap_pkg``.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``lgn_reestimator``
     - pass control, symbol-buffer reads, channel-estimate memory, routing
       of the results (the pipeline's top)
   * - ``lgn_combiner``
     - noise weighting, maximal-ratio combining, floor, CSI, equalization
   * - ``lgn_recip``
     - pipelined reciprocal (table seed and one Newton step)
   * - ``lgn_demapper``
     - demapper pipeline and handshake, normalized axes and their products
       with the LLR scale
   * - ``lgn_demap_metric``
     - piecewise max-log metrics, their scale, rounding and saturation into
       LLRs and header soft values
   * - ``lgn_demap_expected``
     - expected symbol, reliability and the output register
   * - ``lgn_reest_update``
     - re-estimation of a non-final pass and its writes to the other bank
   * - ``lgn_reest_solve``
     - the smoothed numerator over the denominator, rounded and written
       back
   * - ``lgn_reest_error``
     - estimate error at the interior pilots and the next pass's noise
       variance
   * - ``lgn_fifo``
     - small flop FIFO used for the estimate and the two outputs

Pass control
------------

A pass request (``pass_req_t``) is accepted while the pipeline is idle. The
symbol size N, the constellation, the pilot phase, the symbol exponents and
the noise variances are all taken from the request's slot descriptor, so a
register write never reaches a pass in flight. The symbol has
K = 3N/4 + 1 active carriers.

For carrier c = 0 to K - 1 the pass reads the symbol buffer at slot
``pass.slot`` and bin (c - (K - 1)/2) mod N, and takes the channel estimate
for the same carrier. The two reads run independently and are joined in
carrier order in front of the combiner.

* Symbol-buffer reads are issued against eight credits. A credit is taken
  when a request is accepted and returned when the joined carrier enters
  the combiner, so the eight-entry response store never overflows while
  the output stalls. Responses have no ready and are taken in order.
* Pass 0 of a symbol sends one ``chest_req`` (symbol, slot, descriptor) and
  takes the pilot estimator's stream of K beats. The stream must arrive in
  carrier order with ``last`` on carrier K - 1 (checked by assertions).
* A pass with a pass number above 0 reads the estimate from the
  channel-estimate memory instead.

``pass_done`` pulses for one clock when the K symbol-buffer responses and
the K estimates of the pass have been taken. The pipeline is then idle and
can accept the next request, while the tail of the pass is still in the
combiner and demapper.

Channel-estimate memory
~~~~~~~~~~~~~~~~~~~~~~~

The memory has two banks of N_MAX words, each a single-port ``lgn_ram_sp``.
A word holds the estimate of every antenna and the estimate's exponent
(2 x 32 + 6 bits with two antennas, 32 + 6 with one) at address c.

.. list-table::
   :header-rows: 1

   * - pass number p
     - estimate read from
     - non-final pass writes to
   * - 0
     - pilot estimator stream
     - bank 0
   * - 1
     - bank 0
     - bank 1
   * - 2
     - bank 1
     - bank 0
   * - 3
     - bank 0
     - (always final)

A non-final pass writes the re-estimated channel (see Re-estimation) behind
the demapper, one carrier per clock in carrier order, and the last carrier
one clock after the others because its window needs no further carrier.
With ``iterations`` = 0 the single pass is final and takes the pilot
estimator's stream directly.

A pass that reads a bank does not issue its first bank read until every
earlier non-final pass has written its last carrier and set the noise
variance of the next pass, because it reads what that pass writes. Reads and writes never meet on one bank in one clock
(assertion ``a_one_access``). The number of passes comes from the
sequencer, which sets ``pass`` and ``final_pass`` from the ``iterations``
register. The ``iterations`` port itself is not used by the pipeline.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - pass
     - carriers sent
     - destination
   * - non-final, any kind
     - none
     - estimate written to the other bank
   * - final, ``SYM_DATA``
     - data carriers (pilots skipped) in carrier order
     - ``out`` (``llr_beat_t``)
   * - final, ``SYM_SIGNALING``
     - data carriers in carrier order
     - ``soft_bit`` (``hdr_soft_t``)

Pilots are carriers 0 and K - 1 and every carrier with
c mod 12 = 3 (pilot phase), as defined in the waveform specification. The
first data carrier is c = 1 and the last is c = K - 2.

.. list-table:: Fields of an output beat
   :header-rows: 1

   * - field
     - value
   * - ``llr``
     - lanes 0 to 5 as given under Demapper, unused lanes 0
   * - ``sym``
     - descriptor symbol index
   * - ``carrier``
     - c
   * - ``csi``
     - combined CSI (0 for an unreliable carrier or an erasure)
   * - ``constellation``
     - frame constellation from the descriptor
   * - ``frame_start``
     - set on c = 1 of a pass with ``frame_start``
   * - ``erasure``
     - the request's ``erase`` flag
   * - ``last``
     - set on c = K - 2 of a pass with ``frame_end``
   * - ``end_status``
     - ``END_NORMAL``

A header soft value has ``value`` (lane 0 saturated to 8 bits, see below)
and ``last`` on c = K - 2. The signaling symbol is demapped as BPSK
whatever the frame constellation, and the value of carrier c is negated
where the pilot sequence bit w[c] is 1, which removes the transmitter's
scrambling. The sequence comes from an 11-bit register set to all ones at
the start of each pass and stepped once per carrier read.

An erase request runs like any other pass (it reads the slot and takes the
estimate stream) and sends the same beats with LLRs 0, CSI 0 and
``erasure`` set. ``llr_saturated`` pulses for each output beat in which a
used LLR lane saturated. Soft values to the header decoder are not counted.

Number formats
--------------

Values are signed two's complement unless marked unsigned. floor(v / 2^n)
is an arithmetic right shift. clamp(v, a, b) limits v to [a, b].

.. list-table::
   :header-rows: 1

   * - quantity
     - source
     - meaning
   * - y\ :sub:`a` (16-bit re, im)
     - ``rsp.data[a]``
     - carrier value Y\ :sub:`a` = y\ :sub:`a` 2^e\ :sub:`y,a`
   * - e\ :sub:`y,a` (6 bits)
     - ``desc.exponent[a]``
     - FFT block exponent of antenna a
   * - h\ :sub:`a` (16-bit re, im)
     - ``chest.h[a]`` or the bank
     - estimate H\ :sub:`a` = h\ :sub:`a` 2^e\ :sub:`h`
   * - e\ :sub:`h` (6 bits)
     - ``chest.exponent``, per carrier
     - estimate exponent, common to the antennas
   * - v\ :sub:`a` (16 bits, unsigned)
     - ``desc.noise_var[a]``
     - noise variance per carrier from the pilot report,
       sigma\ :sub:`a`\ ^2 = 256 v\ :sub:`a` 2^(2 e\ :sub:`h`), that is
       256 LSB^2 of h at the estimate's exponent

Combiner and equalizer
----------------------

Each antenna is first divided by its noise standard deviation, so that
plain maximal-ratio combining of the scaled values weights each antenna by
abs(H\ :sub:`a`)^2 / sigma\ :sub:`a`\ ^2. The weights
conj(H)/sum abs(H)^2 of unscaled values would be optimal only for equal
noise. With abs(H) = 1 on both antennas and noise variances 0.01 and 0.1
they give 15.6 dB after combining, where the sum of the branch SNRs is
20.4 dB. After scaling, the combined power
rho = sum abs(H'\ :sub:`a`)^2 is the post-combining SNR of a unit-power
symbol, and it drives both the CSI and the LLR scale.

The steps below are exact. Antennas run a = 0 to A - 1 (A = 1 or 2).

#. Noise scale. The variance of the pass v'\ :sub:`a` (see Noise
   variance of a pass under Re-estimation) stands for v\ :sub:`a` in this
   step. A noise variance of 0 is taken as 1. With
   b = floor(log2 v\ :sub:`a`) and M the ten bits below the leading one
   (M = floor(v\ :sub:`a` 2^(15 - b) / 2^5) mod 1024), the variance is
   sigma\ :sub:`a`\ ^2 = (1 + M/1024) 2^(b + 8 + 2 e\ :sub:`h`) to within
   the truncation of M. i = floor(M / 16), j = 64 (b mod 2) + i,
   r = R[j] with R[j] = round(2^15 / sqrt((1 + (2i + 1)/128) 2^(b mod 2))),
   a 128-entry table (32641 down to 23216 for even b, 23080 down to 16416
   for odd b). The remaining factor 2^-(floor(b/2) + 4 + e\ :sub:`h`) goes
   into the exponent.
#. Scaled values, per component:
   y'\ :sub:`a` = floor((y\ :sub:`a` r + 2^14) / 2^15) and
   h'\ :sub:`a` = floor((h\ :sub:`a` r + 2^14) / 2^15).
#. Normalization of the estimate. n\ :sub:`a` is the smaller of the
   redundant sign-bit counts of the two 16-bit components of h'\ :sub:`a`
   (15 for 0 and -1), and h''\ :sub:`a` = h'\ :sub:`a` 2^n\ :sub:`a`. An
   antenna with h'\ :sub:`a` = 0 is empty. This step keeps an empty or weak
   antenna with a small noise variance from setting the alignment below,
   which would otherwise cut the precision of the useful antenna.
#. Exponents. g\ :sub:`a` = -2 (floor(b\ :sub:`a`/2) + 4 + n\ :sub:`a`) is
   the exponent of abs(h''\ :sub:`a`)^2 (e\ :sub:`h` cancels because the
   noise variance is given in the estimate's units), and
   f\ :sub:`a` = g\ :sub:`a` + e\ :sub:`y,a` - e\ :sub:`h` + n\ :sub:`a` is
   the exponent of the product below. G and F are the largest g\ :sub:`a`
   and f\ :sub:`a` over the antennas that are not empty (0 when all are
   empty).
#. Products. p\ :sub:`a` = conj(h''\ :sub:`a`) y'\ :sub:`a` (integer
   complex) and q\ :sub:`a` = abs(h''\ :sub:`a`)^2.
#. Alignment and sum, per component:
   z = sum floor(p\ :sub:`a` / 2^min(40, F - f\ :sub:`a`)) and
   P = sum floor(q\ :sub:`a` / 2^min(40, G - g\ :sub:`a`)), with shifts of
   0 for empty antennas.
#. Power normalization. L = floor(log2 P), k = L - 15,
   m = floor(P 2^-k) (2^15 <= m < 2^16), rho exponent e\ :sub:`rho` = k + G,
   so that rho = m 2^e\ :sub:`rho` to within the truncation of m.
#. Floor. The carrier is unreliable when P = 0 or L + G < -6, that is
   when rho is below 2^-6 (about -18 dB). An unreliable carrier has x = 0,
   CSI 0 and all LLRs 0, whatever the constellation.
#. CSI = clamp(8 (L + G + 8) + (floor(m / 2^12) mod 8), 1, 255) for a
   reliable carrier. It is 8 times log2(rho) with a piecewise-linear
   fraction, offset by 64 (rho = 1 gives 64). One step is about 0.38 dB and
   255 is reached at about 72 dB.
#. Numerator. s = clamp(F - G - k - 4, -40, 20),
   w = clamp(floor(z 2^s), -2^17, 2^17 - 1) per component.
#. Reciprocal of m. i = floor(m / 2^9) mod 64,
   S = round(2^16 / (1 + (i + 0.5)/64)),
   c = floor((2^32 - m S) / 2^16), r1 = min(65535, floor(S c / 2^15)).
   r1 approximates 2^31 / m.
#. Equalized symbol, per component:
   x = clamp(floor((w r1 + 2^15) / 2^16), -32768, 32767). x is in Q4.11,
   so x / 2048 is the estimate of the transmitted point on the waveform's
   unit-power scale.

With one antenna the same steps run with a single term, and all alignment
shifts are 0. An antenna left out of a frame (Spoilt acquisitions in the
interface document) has h = 0 and y = 0 on every carrier of its data
symbols, so it is empty and z, P, G and F, and with them x, CSI and the
floor, are exactly those of the other antenna alone. The scaled values y'
and h' are integers, so a carrier whose estimate mantissa is small (an
abs(h) of a few hundred LSB) is equalized with a relative error of about
1/abs(h'). The noise table has six mantissa bits,
so each antenna's weight can be off by up to 0.8 percent.

Demapper
--------

The demapper works per axis on u, the equalized value in units of the
constellation's level spacing, so that the levels sit at odd integers. The
max-log LLR in nats of a bit is rho (d1 - d0), where d0 and d1 are the
smallest squared distances from x to a point with the bit 0 or 1. The
output is twice that (one LSB is half a nat), rounded and saturated.

.. list-table:: Constants per constellation
   :header-rows: 1

   * - constellation
     - C\ :sub:`u`
     - C\ :sub:`p`
     - c\ :sub:`e`
     - C\ :sub:`x`
     - lanes used
   * - BPSK (signaling)
     - 4096
     - 32768
     - 2
     - 8192
     - 1
   * - QPSK
     - 5793
     - 32768
     - 1
     - 5793
     - 2
   * - 16QAM
     - 12953
     - 52429
     - -2
     - 2591
     - 4
   * - 64QAM
     - 26545
     - 49932
     - -4
     - 1264
     - 6

C\ :sub:`u` is round(2^12 / a) for the level scale a (1, 1/sqrt(2),
1/sqrt(10), 1/sqrt(42)). C\ :sub:`p` 2^(c\ :sub:`e` - 16) is 2 a^2 rounded
to a 16-bit mantissa. C\ :sub:`x` is round(2^13 a).

#. u = floor((x C\ :sub:`u` + 2^11) / 2^12) per component, a 19-bit value
   with 11 fraction bits that never saturates.
#. Scale. P = floor(m C\ :sub:`p` / 2^16), s = e\ :sub:`rho` + c\ :sub:`e` - 11.
#. Per axis, v = abs(u) (18 bits), t = P v and
   mu(k, n) = k t - n P 2^11. The thresholds compare v with 2, 4 and 6
   (4096, 8192 and 12288 with 11 fraction bits), strictly greater.

   .. list-table:: Metrics
      :header-rows: 1

      * - constellation
        - sign bit, before its sign
        - first Gray bit
        - second Gray bit
      * - BPSK, QPSK
        - mu(4, 0)
        -
        -
      * - 16QAM
        - v <= 2: mu(4, 0), else mu(8, 8)
        - mu(4, 8)
        -
      * - 64QAM
        - v <= 2: mu(4, 0), v <= 4: mu(8, 8), v <= 6: mu(12, 24),
          else mu(16, 48)
        - v <= 2: mu(8, 24), v <= 6: mu(4, 16), else mu(8, 40)
        - v <= 4: -mu(4, 8), else mu(4, 24)

   The sign bit's metric is negated when u < 0.
#. Lanes follow the waveform's bit order, b0 first, in-phase bits before
   quadrature bits: QPSK (sign I, sign Q), 16QAM (sign I, first I,
   sign Q, first Q), 64QAM (sign I, first I, second I, sign Q, first Q,
   second Q), BPSK (sign I). Unused lanes hold 0.
#. Scaling of each lane's metric mu. For s >= 0, value = mu 2^min(s, 8).
   For s < 0, d = min(-s, 40) and value = floor((mu + 2^(d-1)) / 2^d),
   which is round half up.
#. LLR = clamp(value, -31, 31) as a 6-bit field (-32 is never produced).
   The lane is saturated when value is outside [-31, 31]. The header soft
   value is lane 0 clamped to [-127, 127]. Because u has 11 fraction bits,
   a lane can differ from the max-log value of x by up to rho a^2 k / 2^11
   LSB, k being the slope of its metric. This matters only for carriers
   close to a decision boundary at a high SNR.
#. An erased or unreliable carrier has every LLR, the soft value, the CSI,
   the expected symbol and the reliability at 0, and is never counted as
   saturated.

Expected symbol and reliability
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The expected symbol is the soft symbol of re-estimation, and the lane
values T below also give its expected energy there. The reliability is kept
for the model's checks. They are computed from the 6-bit LLRs q of the used lanes, with
T(q) = sign(q) Theta[abs(q)] and
Theta[n] = min(255, round(256 tanh(n/4))) for n = 0 to 31, which is the
expected value of 1 - 2b in Q0.8 for an LLR of q/2 nats.

.. list-table::
   :header-rows: 1

   * - constellation
     - magnitude A per axis (Q.8)
   * - BPSK, QPSK
     - 256
   * - 16QAM
     - 512 + T1
   * - 64QAM
     - 1024 + floor(T1 (512 + T2) / 256)

T0, T1 and T2 are the sign, first and second Gray bit lanes of the axis.
The expected symbol is floor(T0 A C\ :sub:`x` / 2^16) per axis in Q2.13
(8192 is 1.0). BPSK has an imaginary part of 0. The reliability is the
smallest Theta[abs(q)] over the used lanes (0 to 255).

Re-estimation
-------------

Every pass before the final one turns the demapper's soft symbols into a
new channel estimate for the next pass. Each data carrier acts as a virtual
pilot at its expected symbol, and each pilot at its known value. The new
estimate of a carrier is a weighted mean over its two neighbours, each
turned by the phase step that the FFT window's early start puts between
carriers, of the virtual pilots and of the current estimate, in the soft
least-squares form

  H\ :sub:`new` = sum (Y conj(X\ :sub:`s`) + W H) / sum (W + abs(X\ :sub:`s`)^2),

where X\ :sub:`s` is the expected symbol and W = 1 + var X is the prior
weight of the current estimate, var X being the symbol's variance. A
confident carrier (var X near 0) counts with its full energy against a
prior of one unit-energy virtual pilot. An uncertain carrier has a small
abs(X\ :sub:`s`) and a large variance, so it adds little to the numerator
and mostly returns the current estimate. An erased or unreliable carrier
has X\ :sub:`s` = 0 and returns the current estimate alone. The sums run
over the antennas' common weights, so one reciprocal per carrier serves
every antenna. The carrier's own value is left out of its window, so that
its soft symbol is not fed back into its own equalization.

Each pass also measures, at the pilot carriers, the mean squared error of
an estimate from its soft symbols alone, and sets the noise variance of the
next pass from it (see Noise variance of a pass). Wrong decisions made on a
poor estimate therefore raise the variance that the demapper of the next
pass uses, which lowers the LLRs and widens the variance of the soft
symbols, so they do not pull with full weight in later passes.

Soft symbol and weights
~~~~~~~~~~~~~~~~~~~~~~~

Energies are unsigned integers in Q.10 (1024 is 1.0 on the waveform's
unit-power scale). At a data carrier the soft symbol xi is the demapper's
expected symbol (Q2.13, see Expected symbol and reliability), which is 0 on
an erased or unreliable carrier. At a pilot carrier it is
xi = (10923 (1 - 2 w[c]), 0), that is the pilot value 4/3 (1 - 2 w[c]), w
being the pilot sequence bit used for the header soft values.

#. Power, P = floor((xi\ :sub:`re`\ ^2 + xi\ :sub:`im`\ ^2) / 2^16). At a
   pilot P = 1820.
#. Expected energy E. At a pilot E = 1820. At a data carrier, with the
   lane values T(q) of the expected symbol (T0, T1 and T2 the sign, first
   and second Gray bit lanes of an axis):

   .. list-table::
      :header-rows: 1

      * - constellation
        - F per axis (Q.8 level energy)
        - E
      * - BPSK, QPSK
        -
        - 1024
      * - 16QAM
        - 1280 + 4 T1
        - floor((F\ :sub:`I` + F\ :sub:`Q`) 26215 / 2^16)
      * - 64QAM
        - 5376 + 16 T1 + 4 T2 + floor(T1 T2 / 32)
        - floor((F\ :sub:`I` + F\ :sub:`Q`) 6242 / 2^16)

   F is 256 times the expected squared level of the axis, 5 + 4 T1 and
   21 + 16 T1 + 4 T2 + 8 T1 T2 with T in units of 1.0, taking the bits as
   independent. An axis without information (T = 0) gives E = 1024, the
   mean energy of the constellation.
#. Prior weight W = 1024 + max(0, E - P), the weight of the current
   estimate (1 + var X), and the carrier's denominator D = W + P. W lies
   between 1024 and 3413 and D between 1024 and 3413 (2844 at a pilot).

Arithmetic per antenna
~~~~~~~~~~~~~~~~~~~~~~

For carrier c and antenna a, with y and h as under Number formats and the
estimate exponent e\ :sub:`h` of the same carrier:

#. Conjugate product with the soft symbol, integer complex,
   t\ :sub:`re` = y\ :sub:`re` xi\ :sub:`re` + y\ :sub:`im` xi\ :sub:`im`
   and t\ :sub:`im` = y\ :sub:`im` xi\ :sub:`re` - y\ :sub:`re` xi\ :sub:`im`.
#. Alignment to the estimate's exponent and to Q.10, with s = e\ :sub:`y,a`
   - e\ :sub:`h`. For s >= 3, u = t 2^min(s - 3, 16). For s < 3,
   d = min(3 - s, 40) and u = floor((t + 2^(d-1)) / 2^d). Then
   u = clamp(u, -2^29, 2^29 - 1) per component. u is Y conj(xi) in LSB of
   h at exponent e\ :sub:`h`, times 1024.
#. Numerator term, n = u + W h per component (31 bits signed, no clamp
   is needed).
#. Window. The FFT window starts G/8 samples early (see the sequencer),
   which turns the estimate by -theta from one carrier to the next, with
   theta = 2 pi (G/8) / N = pi / 16, pi / 32 and pi / 64 for guard 1/4,
   1/8 and 1/16 (the reserved guard code is taken as 1/16). With
   C = round(2^15 cos theta) and S = round(2^15 sin theta) (32138 and
   6393, 32610 and 3212, 32729 and 1608), A = n(c-1) + n(c+1) and
   B = n(c+1) - n(c-1), for 0 < c < K - 1

   N\ :sub:`re` = floor((A\ :sub:`re` C - B\ :sub:`im` S + 2^14) / 2^15),

   N\ :sub:`im` = floor((A\ :sub:`im` C + B\ :sub:`re` S + 2^14) / 2^15),

   and Q = D(c-1) + D(c+1). N is the sum of n(c-1) e^(-j theta) and
   n(c+1) e^(j theta). The edge carriers 0 and K - 1 are pilots and take
   their own terms, N = n(c) and Q = D(c), which feed back no decision.
#. Reciprocal of Q. With L = floor(log2 Q) and the mantissa
   m = Q 2^(15 - L) (2^15 <= m < 2^16), r1 is formed from m as in step 11
   of Combiner and equalizer, so r1 approximates 2^31 / m.
#. New estimate, per component,
   h\ :sub:`new` = clamp(floor((N r1 + 2^(15 + L)) / 2^(16 + L)), -32768, 32767),
   which is N / Q.
#. The word written to the other bank at address c holds
   h\ :sub:`new` of every antenna and the exponent e\ :sub:`h` of carrier
   c, unchanged.

The pilot estimator gives one exponent per frame bank, so e\ :sub:`h` is
the same on every carrier of a pass. An estimate stream whose exponent
changed within a pass would have terms of different exponents summed
without alignment (assertion ``a_exponent_steady``).

Estimate error at the pilots
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interior pilots are the pilot carriers with 0 < c < K - 1. At each of
them the virtual pilots of its two neighbours alone, without the current
estimate, are compared with the pilot's own least-squares value. The
current estimate is left out because it holds the pilot's own observation
(the pilot estimator interpolates through it), which would hide the error.
The difference measures the error of an estimate from the soft symbols plus
the noise of one pilot. Each pilot is weighted by the power of its
neighbours' soft symbols, so no divide is needed per pilot. At each
interior pilot c and for each antenna:

#. Pilot value, g = floor((9 u(c) + 2^13) / 2^14) per component, with u
   from step 2 above. This is Y / (4/3 (1 - 2 w[c])) in LSB of h.
#. Neighbours' power, Q\ :sub:`v` = P(c-1) + P(c+1), and their turned
   sum A, formed from u as N is formed from n in step 4 above: with
   B\ :sub:`u` = u(c-1) + u(c+1) and D\ :sub:`u` = u(c+1) - u(c-1),
   A\ :sub:`re` = floor((B\ :sub:`u,re` C - D\ :sub:`u,im` S + 2^14) / 2^15)
   and A\ :sub:`im` = floor((B\ :sub:`u,im` C + D\ :sub:`u,re` S + 2^14) / 2^15).
   The turn matters here because the two neighbours' powers differ.
#. e = clamp(floor((A - Q\ :sub:`v` g) / 2^10), -32768, 32767) per
   component.
#. S\ :sub:`a` is the sum of e\ :sub:`re`\ ^2 + e\ :sub:`im`\ ^2 over the
   interior pilots of the pass (unsigned, 40 bits), and R, common to the
   antennas, the sum of Q\ :sub:`v`\ ^2 (unsigned, 34 bits).

At the end of the pass M\ :sub:`a` = 0 when R = 0. Otherwise, with
L = floor(log2 R), the mantissa m = floor(R 2^15 / 2^L) (2^15 <= m < 2^16)
and r1 formed from m as in step 11 of Combiner and equalizer,

  M\ :sub:`a` = min(65535, floor(S\ :sub:`a` r1 / 2^(L + 4))),

which is 2^12 S\ :sub:`a` / R. The weighted mean squared difference is
2^20 S\ :sub:`a` / R in LSB^2 of h, and M\ :sub:`a` gives it in the unit
of the noise variance (256 LSB^2 of h).

Noise variance of a pass
~~~~~~~~~~~~~~~~~~~~~~~~

The combiner of every pass, the final one included, uses the variance
v'\ :sub:`a` in place of the descriptor's v\ :sub:`a` (step 1 of Combiner
and equalizer). It is the noise variance plus the mean squared error of the
pass's channel estimate, in the same unit.

.. list-table::
   :header-rows: 1

   * - pass number p
     - v'\ :sub:`a`
   * - 0
     - min(65535, v\ :sub:`a` + floor(9 v\ :sub:`a` / 16))
   * - 1 to 3
     - min(65535, v\ :sub:`a` + max(0, M\ :sub:`a` - floor(9 v\ :sub:`a` / 16))),
       with M\ :sub:`a` from pass p - 1

For the first pass the estimate's error is taken as that of one
least-squares pilot, 9/16 of the pilot report's noise variance. For a later
pass M\ :sub:`a` holds the error of an estimate from the soft symbols alone
plus the noise of one pilot (9/16 of the noise variance), which is removed
again. The estimate that the pass uses also holds the previous estimate, so
its error is somewhat smaller than M\ :sub:`a` shows, and the variance errs
on the high side. The CSI and
the LLRs of every pass follow from v'. The quality mark stays on the pilot
report's SNR.

Choice of the algorithm
~~~~~~~~~~~~~~~~~~~~~~~

The window, the weights and the merge were chosen with the floating-point
receiver. ``make reest-study`` runs the candidates (scripts/reest_study.py)
on the sample logs of the ``make mer`` gain runs at 0 iterations, simulated
again on their seeds, (16QAM, 20 dB per
antenna, two antennas, two paths per antenna fading independently at
1.6 kHz, the second path 1 to 8 samples late and 6 to 10 dB down, guard
1/16, 22 measured frames of 32 data symbols). The candidates were studied
with hard decisions, which the soft symbols have since replaced. The table
gives the MER after the final pass of three iterations (the mean error
power over the frames) and the uncoded bit error rate in units of 10^-3,
each with the time interpolation setting that gives the higher MER, which
was the setting without time interpolation for every row. The first row
equalizes with the true channel of each symbol, which the radio model logs
(Verification document, Ideal channel knowledge).

.. list-table:: Faded channel, ``make reest-study``
   :header-rows: 1

   * - estimate
     - N = 256
     - N = 512
     - N = 1024
   * - ideal channel knowledge
     - 19.36 dB, 1.19
     - 15.91 dB, 6.64
     - 10.83 dB, 37.1
   * - pilots only (0 iterations)
     - 17.95 dB, 2.25
     - 14.69 dB, 10.2
     - 9.43 dB, 47.9
   * - soft symbols, one neighbour each side, own carrier left out (the
       receiver's)
     - 19.35 dB, 1.90
     - 15.99 dB, 9.46
     - 10.72 dB, 47.2
   * - decisions, one neighbour each side, own carrier left out
     - 19.30 dB, 1.97
     - 15.69 dB, 9.75
     - 10.25 dB, 48.3
   * - 2 each side
     - 19.26 dB, 1.73
     - 15.71 dB, 9.17
     - 10.30 dB, 46.6
   * - 4 each side
     - 19.22 dB, 1.58
     - 15.74 dB, 8.44
     - 10.37 dB, 44.8
   * - 8 each side
     - 19.08 dB, 1.53
     - 15.77 dB, 7.79
     - 10.53 dB, 42.4
   * - 1, 2, 4 or 8 each side, chosen per pass
     - 19.22 dB, 1.57
     - 15.75 dB, 8.35
     - 10.37 dB, 44.7
   * - own carrier in the window
     - 20.42 dB, 1.98
     - 16.38 dB, 9.67
     - 10.59 dB, 47.6
   * - reliability squared
     - 19.29 dB, 1.91
     - 15.66 dB, 9.74
     - 10.20 dB, 48.2
   * - merged into the pilot estimate
     - 18.36 dB, 1.99
     - 15.03 dB, 9.76
     - 9.75 dB, 47.9
   * - previous symbol's final estimate, quarter weight
     - 19.32 dB, 1.92
     - 15.48 dB, 10.8
     - 9.89 dB, 52.6
   * - transmitted points as decisions, cubic fit over 16 each side
     - 18.78 dB, 1.56
     - 15.39 dB, 8.00
     - 10.16 dB, 40.9

With ideal channel knowledge the one-tap equalizer gains 1.41, 1.22 and
1.40 dB over the better pilot-only estimate, less than the iteration gain
of 1.5 dB that the requirements set for this channel. The remaining error
is the noise and the intercarrier interference of the Doppler spread (0.04,
0.08 and 0.16 carrier spacings), which a one-tap equalizer keeps with any
channel estimate. The soft symbols reach the ideal MER at N = 256 and pass
it by 0.08 dB at N = 512, with bit error rates well above the ideal ones,
so that excess is a bias of the estimate towards the decisions and not a
better estimate. The window with the carrier itself passes the ideal MER
further for the same reason, because the carrier's own decision returns
into its estimate (see below). The last row fits a cubic over 32
neighbours to the received values divided by the transmitted points, and
lies below the ideal figure.

Wider windows lower the bit error rate of these channels by up to a fifth,
because their delay spread is at most N/32 samples. On a static channel with
a delay near the guard they lose several dB, as the next table shows
(``make reest-study``, four frames of 32 data symbols on
frequency-domain channels with the second path 6 dB down, 20 dB per
antenna, the pilot estimate with time interpolation). The same window must
serve every delay up to the guard, so one neighbour on each side was kept.

A width chosen in every pass takes most of the lower bit error rate without
that loss. The four means are formed side by side, and the one with the
smallest sum of squared differences to the merged values of the pass is
written. It stays within 0.2 dB of one neighbour on every static channel of
the table. On a static channel one neighbour reaches or passes the MER of
ideal channel knowledge at short delays, which is the return of the
carrier's own decision described below. It needs a delay line of 17 merged values and three more window sums
per antenna, and the write of a carrier would trail it by eight carriers. It
was not built.

.. list-table:: Static channel, MER after three iterations, ``make reest-study``
   :header-rows: 1

   * - N, guard, second path
     - ideal channel
     - pilots only
     - 1 each side
     - 2 each side
     - 4 each side
     - 8 each side
     - chosen per pass
   * - 256, 16, 2
     - 23.32 dB
     - 22.18 dB
     - 23.53 dB
     - 23.41 dB
     - 23.29 dB
     - 22.81 dB
     - 23.41 dB
   * - 256, 16, 8
     - 23.14 dB
     - 21.91 dB
     - 23.19 dB
     - 22.47 dB
     - 19.51 dB
     - 13.43 dB
     - 23.03 dB
   * - 256, 16, 16
     - 22.79 dB
     - 20.37 dB
     - 20.92 dB
     - 17.13 dB
     - 11.28 dB
     - 8.72 dB
     - 20.92 dB
   * - 1024, 64, 32
     - 22.35 dB
     - 21.13 dB
     - 22.37 dB
     - 21.45 dB
     - 17.69 dB
     - 10.72 dB
     - 22.19 dB
   * - 1024, 64, 64
     - 23.53 dB
     - 21.58 dB
     - 22.38 dB
     - 19.51 dB
     - 14.33 dB
     - 10.78 dB
     - 22.38 dB
   * - 256, 64, 16
     - 22.33 dB
     - 19.78 dB
     - 20.18 dB
     - 16.10 dB
     - 9.90 dB
     - 7.24 dB
     - 20.18 dB

The other candidates were rejected for these reasons.

* With the carrier itself in the window, the MER counted against the
  transmitted points rises towards what the decisions alone give, with no
  lower bit error rate. The carrier's decision is returned to it with
  overconfident LLRs.
* Merging into the pilot estimate in every pass, instead of the current
  estimate, removes the return of a carrier's own observation through its
  neighbours. It gives the same bit error rate as the chosen merge at a
  lower MER, and it would need a third bank for the pilot estimate.
* A steeper reliability weight (its square) changed nothing by more than
  0.05 dB.
* The previous symbol's final estimate, turned by the common phase between
  it and the pilot estimate and averaged in with a quarter of the weight,
  is as good as the chosen merge at N = 256 and worse at N = 512 and 1024.
  From one symbol to the next the channel moves by 4, 9 and 17 percent of
  a Doppler cycle, and a common phase cannot follow two paths that
  fade independently. It would also need a memory for the previous
  estimate.

Without the turn, the mean of two neighbours shrinks the estimate by
cos theta in every pass, which at guard 1/4 leaves the iterations no better
than the pilots. A merge that smooths only the difference to the current
estimate diverges over the passes, because a window without its centre has
a negative response at some spacings.

The study above was made with decisions from the LLR signs and the merge
weight of the reliability. The soft form that replaced it uses the same
window and turn, with the expected symbol and its variance in place of the
decision and its reliability, and one reciprocal per carrier that all
antennas share. Its measured gain is given under Verification.

Timing
------

The combiner is a 17-stage pipeline and the demapper a 12-stage pipeline,
each holding its stages while its output is not taken. The largest steps
per stage are the 16 x 16-bit squares of the combiner, the reciprocal and
the 54-bit saturating shift of the numerator. The conjugate products of the
combiner and of the re-estimation multiply by the upper and the low byte of
the sample or of the soft symbol, and the next stage adds the four parts of
each sum. The demapper adds three times the axis product in two halves and
adds the carry of the low half where it picks the slopes. The
re-estimation's turn and quotient multiply halves of their operands by bytes
of the factor. None of these splits adds a clock. The output and the
soft stream each leave through a two-entry FIFO, so ``out_ready`` and
``soft_ready`` do not reach back into the pipeline in the same clock.

A non-final pass never waits for ``out_ready`` or ``soft_ready``. The
demapper's output is always taken for it, and ``lgn_reest_update`` has no
stall: seven stages up to the carrier's terms (soft symbol and lane values,
squares and conjugate products, their sums, expected energy and alignment
shift, weights with rounding and clamp, prior products with the pilot
value, numerator), the window register, and ten stages to the bank write
in ``lgn_reest_solve`` (neighbour sums and the denominator, the partial
turn products, the upper and lower sums of each product, the upper and
lower parts of the turned sum, the rounded numerator, the partial products
of the quotient, its upper and lower sums, the quotient over 2^15, rounding
and clamp). The reciprocal (``lgn_recip``) runs beside the turn from the
denominator's register. The bank write of a carrier follows it out of the
demapper by 17 clocks.
``lgn_reest_error`` takes the neighbours' virtual pilots from the window
register, turns them and adds the pilot's error to its sums in seven
stages, and forms M\ :sub:`a` through a reciprocal of its own. It takes the
next pass's noise variance six clocks after the last write, because the
last interior pilot can be as close as three carriers to the last carrier.
Only then does the next pass count the bank as written. A
stall of the output holds the final pass, and a pass queued behind it in
the pipeline waits with it.

With the symbol buffer, the estimate stream and the output always ready,
the four passes of a symbol (``iterations`` = 3) take 3,247 clocks at
N = 1024 and 943 clocks at N = 256 from the first request to the last
``pass_done``, against 4K = 3,076 and 772 carrier clocks, within the
budget of 3,316 and 1,012 clocks for four passes. The last output beat of
the symbol (carrier K - 2) is taken 29 clocks after the last
``pass_done`` (``make test ONLY=unit.pass_pipeline``).

Clear and reset
---------------

``rst_n`` and ``clear`` both return the pipeline to idle: pass state,
counters, credits, the response store, the estimate FIFO, every pipeline
stage, both output FIFOs and the count of pending bank writes. A beat that
was presented on ``out`` or ``soft_bit`` is withdrawn by ``clear``. The
sequencer therefore asserts ``clear`` only after the pass in progress has
delivered its beats. The contents of the channel-estimate banks are kept
and are not used again before they are rewritten.

While ``clear`` is high, ``pass_ready``, ``chest_req_valid``,
``chest_ready`` and ``rd_valid`` are held low, so no request is taken or
issued. Symbol-buffer responses that arrive while ``clear`` is high are
dropped. The symbol buffer must not deliver, after ``clear`` has
fallen, a response to a request it accepted before ``clear``. The symbol
buffer meets this by clearing its own response pipeline.

Ports
-----

.. list-table:: ``lgn_reestimator``
   :header-rows: 1

   * - port
     - direction
     - description
   * - ``clk``, ``rst_n``, ``clear_next``
     - in
     - clock, asynchronous reset, datapath clear of the next clock
       (registered here as ``clear``)
   * - ``iterations``
     - in
     - not used (the sequencer applies it)
   * - ``pass_valid``, ``pass_ready``, ``pass``
     - in, out, in
     - pass request
   * - ``pass_done``
     - out
     - pulse when the pass has read its last carrier
   * - ``chest_req_valid``, ``chest_req_ready``, ``chest_req``
     - out, in, out
     - estimate stream request, pass 0 only
   * - ``chest_valid``, ``chest_ready``, ``chest``
     - in, out, in
     - estimate stream in carrier order
   * - ``rd_valid``, ``rd_ready``, ``rd``
     - out, in, out
     - symbol-buffer read (slot, bin)
   * - ``rsp_valid``, ``rsp``
     - in
     - symbol-buffer response, in request order, no ready
   * - ``out_valid``, ``out_ready``, ``out``
     - out, in, out
     - LLR beats to the output unit
   * - ``soft_valid``, ``soft_ready``, ``soft_bit``
     - out, in, out
     - soft values to the header decoder
   * - ``llr_saturated``
     - out
     - pulse per output beat with a saturated LLR

Verification
------------

The unit testbench (dv/unit/pass_pipeline) drives the pipeline at three
builds at once, two antennas with N_MAX = 1024 and one antenna with
N_MAX = 256 and 1024, through a stand-in symbol buffer with a fixed read
latency of three clocks and random ready, and a stand-in estimate stream
with random gaps. A reference model written from this document in
SystemVerilog computes every combiner and demapper result, and the C++ pass
model (dv/model/lgn_pass_model.cc, with its own combiner and demapper)
computes the estimate that every non-final pass writes and the noise
variance of the next pass. The next pass's expected results are computed
from that estimate and that variance. The testbench checks:

* every combiner result (x, rho, CSI, floor) and every demapper result
  (LLRs, CSI, expected symbol, reliability) of every pass, bit for bit;
* every estimate written to a bank, every carrier of every non-final pass
  (bank, address, both antennas' values, exponent), bit for bit against
  the C++ model;
* every output beat and header soft value, field for field, in order;
* every reliable carrier of every pass against a floating-point computation
  from the same inputs: the equalized symbol (within 0.5 percent, three LSB,
  the weight and rounding errors given above, and the rounding of each
  antenna's own scaled mantissa in proportion to its weight), the CSI
  (within two steps below and one above 8 log2(rho) + 64, widened by the
  same mantissa rounding), every LLR of the equalized symbol by search over
  the constellation (within 1 LSB, 3 percent and the resolution limit above,
  and saturated beyond 33) and the expected symbol (within 1 percent and
  8 LSB);
* the LLR signs against the transmitted bits (mapped from the waveform
  specification) on carriers with a combined SNR (rho) of at least 24, 30
  or 36 dB for QPSK, 16QAM and 64QAM, after re-estimation too;
* the count of ``pass_done`` and ``llr_saturated`` pulses;
* that every size from 256 to N_MAX had non-final passes of every
  constellation and of the signaling symbol;
* the combined MER with abs(H) = 1 on both antennas and noise variances
  0.01 and 0.1, which must be within 0.5 dB of 20.41 dB;
* on a held estimate (below), that the soft symbols of the second pass's
  wrong decisions have on average at least 1.25 times the variance that
  the descriptor's noise variance alone would give them.

A second test, ``unit.pass_held``, runs the same testbench on held
estimates alone (16 symbols on the two-antenna build with N_MAX = 1024 and
on the one-antenna build with N_MAX = 256) and also checks that the noise
variance of every later pass exceeds the descriptor's by at least half the
mean squared error of the estimate that pass uses, measured against the
true channel over all carriers. The main test prints these comparisons
without judging them.

The channel has two paths per antenna, the second up to N/128 samples late,
and the phase step of the window's early start for a random guard, so that
re-estimation sees a channel like the receiver's. The stimulus covers every
constellation, N from 32 to N_MAX, iterations 0 to 3, three iterations at
every size from 256 to N_MAX for every constellation and the signaling
symbol, one antenna in a deep null, both antennas in a deep fade on a
quarter of the carriers, unequal noise, random output backpressure between
30 and 100 percent with stalls of 500 to 3,000 clocks, erase requests, and
``clear`` in mid-pass followed by new traffic. Four symbols of 16QAM at
N = N_MAX with three iterations stand for the held symbol of the design
review (Soft symbols after a poor estimate): the noise variance is 0.01 on each antenna and the
estimate stream is the channel plus a complex Gaussian error of variance
0.06, so the first pass's soft symbols are overconfident.

.. list-table:: Results (seeds 1 to 13, ``make test ONLY=unit.pass_pipeline`` and the same testbench on seeds 2 to 13)
   :header-rows: 1

   * - check
     - result
   * - bit-exact combiner, demapper, output and soft values
     - no mismatch
   * - bit-exact estimate writes and next-pass noise variances, 109,000 to 123,000 writes per seed
     - no mismatch
   * - floating-point checks, 161,000 to 184,000 carriers per seed
     - no mismatch
   * - combined MER, noise variances 0.01 and 0.1
     - 20.28 to 20.50 dB (limit 19.91 dB)
   * - held estimate, wrong decisions' soft-symbol variance against the
       descriptor's noise variance alone
     - 1.74 times or more (limit 1.25)
   * - ``unit.pass_held``, variance of a later pass against half the true
       error (seed 1)
     - below it in 20 of 144 passes (known failure)

The random start state of the pipeline, checked on the design with
decisions, was not run again on the soft re-estimation.

Iteration gain
~~~~~~~~~~~~~~

The gain runs of ``make mer-ci`` (``mer_gain_ci_*``: 16QAM, 20 dB per
antenna, two paths fading independently at 1.6 kHz, guard 1/16, six frames
of 32 data symbols) were run on this pipeline with the rest of the receiver
as on the main line. The gain is taken against the better pilot-only
setting, which is the one without time interpolation at every N. MER is in
dB, design against the floating-point receiver on the same samples.

.. list-table:: Gain runs, ``make mer ONLY=mer_gain_ci_``
   :header-rows: 1

   * - run
     - N = 256
     - N = 512
     - N = 1024
   * - three iterations, no time interpolation
     - 18.38 / 18.42
     - 16.84 / 16.80
     - 10.42 / 11.33
   * - three iterations, time interpolation
     - 17.80 / 17.48
     - 13.23 / 13.38
     - 1.04 / 0.91
   * - pilots only, no time interpolation
     - 16.93 / 17.03
     - 15.39 / 15.32
     - 9.50 / 9.46
   * - pilots only, time interpolation
     - 14.69 / 14.77
     - 8.56 / 9.00
     - -0.38 / -1.52
   * - iteration gain over the better pilot-only setting
     - +1.44 / +1.39
     - +1.45 / +1.48
     - +0.92 / +1.87
   * - iteration gain over the other pilot-only setting
     - +3.69 / +3.65
     - +8.28 / +7.80
     - +10.80 / +12.85

With decisions in place of soft symbols the same runs gained +1.21, +1.21
and +0.61 dB. No setting reaches 1.5 dB, and ideal channel knowledge stays
below it on the longer frames of ``make reest-study`` (see Choice of the
algorithm). At N = 1024 the design gains about 1 dB less than the
floating-point receiver. Their pilot-only estimates differ per symbol by up
to 6 dB either way there, and the design's passes recover less of its
weak symbols. A per-symbol noise variance from the pilots in place of the
preamble's in the floating-point receiver raises its MER (11.69 dB), so the
noise source is not the cause. The cause was not found.

Known limitations
-----------------

* The noise variance is read with the exponent of the estimate beat. The
  pilot estimator gives both per frame bank, so they agree, but an
  estimate whose exponent changed after the report would be weighted with
  a wrong noise level.
* The turn of the neighbours assumes the sequencer's early window start of
  G/8 samples. The rest of the channel's phase slope (its mean delay within
  the window) is not turned, and shrinks the estimate by the cosine of the
  remaining step per carrier in every pass.
* A carrier's own observation returns into its estimate through its
  neighbours from the second non-final pass on, with about an eighth of
  the weight or less, so the final LLRs of a wrong decision are somewhat
  overconfident, and the MER can pass that of ideal channel knowledge
  (see Choice of the algorithm).
* The iteration gain of 1.5 dB that the requirements set for 16QAM at
  1.6 kHz is not reached at N = 256, 512 or 1024. With ideal channel
  knowledge the floating-point receiver gains 1.41, 1.22 and 1.40 dB over
  the pilots on the same frames (``make reest-study``), because the noise
  and the intercarrier interference stay in the MER of a one-tap
  equalizer.
* The first pass takes the estimate's error as that of one least-squares
  pilot, whatever the pilot estimator did. A symbol whose pilots were held
  or extrapolated is demapped in its first pass with a variance that is too
  low, and only the later passes see its error.
* The error of a pass's estimate is measured on N/16 pilots or fewer per
  antenna, 15 or 16 at N = 256, so the variance of a later pass scatters by
  about a quarter of its value from symbol to symbol.
* An antenna in a deep null gets an estimate of a few LSB from
  re-estimation, which the combiner equalizes with the relative rounding
  error of its small scaled mantissa (see Combiner and equalizer).
