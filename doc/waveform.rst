Waveform
========

Lagoon-COFDM receives frames of orthogonal frequency-division multiplexed
symbols. Every quantity a transmitter or a bit-accurate model needs is given
here. Numbers are exact unless marked otherwise.

Symbols and carriers
--------------------

A symbol of size N (256, 512 or 1024, and 32 or 64 in formal builds) has
K = 3N/4 + 1 active carriers. The logical carrier index c runs from 0 to
K - 1 and maps to the frequency bin k = c - (K - 1)/2, so the DC bin is
active and the carriers are placed symmetrically around it. FFT bin b of an
active carrier is k mod N. All other bins are null.

.. list-table::
   :header-rows: 1

   * - N
     - K
     - (K - 1)/2
     - guard 1/4, 1/8, 1/16 (samples)
   * - 256
     - 193
     - 96
     - 64, 32, 16
   * - 512
     - 385
     - 192
     - 128, 64, 32
   * - 1024
     - 769
     - 384
     - 256, 128, 64

The time-domain symbol is x[n] = sum over k of X[k] exp(j 2 pi k n / N),
n = 0 to N - 1, preceded by a cyclic prefix of its last G samples
(G = N/4, N/8 or N/16). The transmitter scale is free, because the AGC
removes it.

Frame
-----

A frame is a preamble symbol, a signaling symbol (symbol index s = 0) and L
data symbols (s = 1 to L, L from 1 to 255). Every symbol of a frame has the
same N and G, and the preamble carries a cyclic prefix like any other symbol.
Frames can follow each other with no gap, or with any gap.

Preamble
--------

The preamble uses the even carriers only (c even, which is k even because
(K - 1)/2 is even). Carrier c carries sqrt(2) (1 - 2 p[c/2]), where p is the
sequence of the generator x^9 + x^4 + 1 started from the all-ones state,
one output bit per even carrier, in increasing c. Odd carriers are zero. The
useful part of the preamble therefore consists of two identical halves of
N/2 samples.

The generators in this document are Fibonacci shift registers. For
x^9 + x^4 + 1 the register r[8:0] outputs r[8] and shifts in r[8] xor r[3];
for x^11 + x^2 + 1 the register r[10:0] outputs r[10] and shifts in
r[10] xor r[1]. The first output bit is the top bit of the starting state.

Pilots
------

Carrier c of symbol s (signaling and data symbols) is a pilot when
c mod 12 = 3 (s mod 4), or when c = 0 or c = K - 1. The pilot phase of a
symbol is s mod 4. A pilot carries (4/3) (1 - 2 w[c]) + 0j, where w is the
sequence of the generator x^11 + x^2 + 1 started from the all-ones state,
restarted at every symbol and advanced once per carrier for c = 0 to K - 1,
so that w[c] depends on c alone.

.. list-table:: Data carriers per symbol
   :header-rows: 1

   * - N
     - pilot phase 0
     - pilot phase 1, 2, 3
   * - 256
     - 176
     - 175
   * - 512
     - 352
     - 351
   * - 1024
     - 704
     - 703

Data carriers
-------------

Every carrier that is neither a pilot nor null is a data carrier. Data
carriers are taken in increasing c. Each carries m bits (2, 4 or 6 for QPSK,
16QAM and 64QAM), b0 first. The first m/2 bits select the in-phase level and
the last m/2 the quadrature level with the same per-axis Gray map:

.. list-table::
   :header-rows: 1

   * - constellation
     - axis bits
     - levels
     - scale
   * - QPSK
     - s
     - s = 0: +1, s = 1: -1
     - 1/sqrt(2)
   * - 16QAM
     - s, g1
     - sign from s (0 positive), magnitude 3 for g1 = 0 and 1 for g1 = 1
     - 1/sqrt(10)
   * - 64QAM
     - s, g1, g2
     - sign from s, magnitude 7, 5, 3, 1 for g1 g2 = 00, 01, 11, 10
     - 1/sqrt(42)

The receiver's log-likelihood ratio of a bit is positive when the bit is
more likely 0.

Signaling symbol
----------------

The signaling symbol (s = 0, pilot phase 0) carries the header codeword as
BPSK on its data carriers, scrambled by the pilot sequence: the j-th data
carrier, at carrier c, carries (1 - 2 v[j mod n]) (1 - 2 w[c]), where
v[0..n-1] is the codeword in transmission order and w is the pilot sequence
below. Without the scrambling the long runs of zero bits in a header would add
up in phase, and the symbol would peak about 20 dB above its mean power at its
first sample, which makes the AGC step down inside the detection window. At N = 256 the short
header is sent (n = 176, filling the 176 data carriers exactly). At N = 512
and 1024 the long header is sent (n = 248) and repeats cyclically over the
352 or 704 data carriers.

Header
------

The header is k = 168 bits (long) or 96 bits (short), sent first bit first.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - values
   * - 0 to 1
     - constellation
     - 0 QPSK, 1 16QAM, 2 64QAM, 3 reserved (the header fails)
   * - 2 to 9
     - L, most significant bit first
     - 1 to 255, 0 fails the header
   * - 10 to 11
     - FFT size echo
     - log2(N) - 8 (0, 1, 2); in formal builds log2(N) - 5
   * - 12 to 13
     - guard echo
     - 0 for 1/4, 1 for 1/8, 2 for 1/16, 3 fails the header
   * - 14 to 29
     - frame counter, most significant bit first
     - free running at the transmitter
   * - 30 to k - 17
     - user bits (122 long, 50 short)
     - delivered to software
   * - k - 16 to k - 1
     - CRC-16
     - see below

The CRC-16 has the polynomial x^16 + x^12 + x^5 + 1, an initial register of
all ones, no reflection and no final inversion. It is computed over header
bits 0 to k - 17 in transmission order, and its register is sent most
significant bit first.

The header is protected by the binary BCH code with t = 8 over GF(2^10),
with alpha a root of the primitive polynomial x^10 + x^3 + 1. Its generator
g(x) is the product of the minimal polynomials of alpha, alpha^3, ...,
alpha^15, of degree 80. The code is shortened from 1023 to n = k + 80. The
header bit h[i] (i = 0 to k - 1) is the coefficient of x^(k-1-i) in m(x), and
the codeword is c(x) = m(x) x^80 + (m(x) x^80 mod g(x)). The codeword is sent
from the coefficient of x^(n-1) down to x^0, so v[i] = h[i] for i < k and
the parity follows.

A header passes when the decoder finds a correctable error pattern, the
corrected word has zero syndrome, the number of roots found equals the
degree of the error locator, the CRC holds, the constellation, L and guard
fields hold legal values, and the FFT size and guard echoes equal the frame's
own N and G.

Carrier frequency offset
------------------------

A received signal with a carrier frequency offset of e carrier spacings is
x[n] exp(j 2 pi e n / N). The fractional estimate from the preamble halves
resolves e modulo 2. The integer search covers even offsets m from -16 to
+16 carrier spacings at every N, which is the specification's search range.
