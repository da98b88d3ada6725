Header decoder
==============

The header decoder (``lgn_header_decoder``) turns the soft values of the
signaling symbol into a checked header. It adds the cyclic copies of each
codeword position, decides every position, and decodes the word with the
binary BCH code of the Waveform section (t = 8 over GF(2^10), n = 176 or
248). The decoder computes the syndromes from the remainders of the word by
the eight minimal polynomials, finds the error locator with the simplified
inversionless Berlekamp-Massey algorithm, and finds its roots with a Chien
search of eight positions per clock. The corrected word is then checked
again: its syndrome, the root count, the CRC-16, the field values and the
echoes must all hold before the header is delivered as good.

The decode structure follows the paper "Design and verification of the BCH
codec in a flash memory controller" (in Chinese, Communications Technology,
2012): the syndromes from remainders in
its section 2, the simplified inversionless Berlekamp-Massey algorithm in
section 3, and the premultiplied Chien search for several code lengths in
section 4.

The decoder reads no register. The code length comes from the ``log2n``
field of the frame context given with ``start``, and the echoes are checked
against the ``log2n`` and ``guard`` fields of the same context.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - use
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and active-low asynchronous reset
   * - ``clear``
     - in
     - 1
     - synchronous datapath clear
   * - ``start``, ``ctx``
     - in
     - 1, ``frame_ctx_t``
     - start of one decode with the frame's context
   * - ``soft_valid``, ``soft_ready``, ``soft_bit``
     - in, out, in
     - ``hdr_soft_t``
     - soft values of the data carriers, ``last`` on the final one
   * - ``result_valid``, ``result``
     - out
     - ``hdr_result_t``
     - one-clock pulse with the decoded header or the cause of failure

Code length
-----------

.. list-table::
   :header-rows: 1

   * - ``ctx.log2n``
     - header k (bits)
     - codeword n (bits)
     - soft values sent
     - copies per position
   * - 8
     - 96
     - 176
     - 176
     - 1
   * - 9
     - 168
     - 248
     - 352
     - 2 for positions 0 to 103, 1 for the rest
   * - 10
     - 168
     - 248
     - 704
     - 3 for positions 0 to 207, 2 for the rest
   * - below 8 (formal builds)
     - 96
     - 176
     - fewer than 176
     - 1 for the positions that receive a value

Codeword position i is the transmission index of the Waveform section. It
holds header bit i for i < k and the parity after it, and is the
coefficient of x^(n-1-i) of the received polynomial r(x).

Soft combining and decision
---------------------------

``soft_ready`` is high from the clock after ``start`` until the value with
``last`` has been accepted, so one value can be taken every clock. The j-th
accepted value (j counted from 0) is added to the accumulator of position
j mod n. Each of the 248 accumulators is 10 bits wide, signed and cleared at
``start``. A position receives at most three copies, whose sum lies between
-384 and 381, so the accumulators never overflow. A value that would start
a fourth copy is a protocol error, which an assertion reports. The decided
bit of a position is 1 when its sum is negative and 0 otherwise. A zero sum,
and a position that received no value, therefore decide 0.

Syndromes
---------

The decided word is read eight positions per clock, position 8c first in
clock c, for n/8 clocks (22 or 31). Eight 10-bit registers hold the
remainders b_j(x) = r(x) mod m_j(x), where m_j is the minimal polynomial of
alpha^j for j = 1, 3, ..., 15. Each clock shifts eight bits in at the low end,
one bit at a time from the first position, reducing by m_j after every bit.
The remainders start at zero.

.. list-table:: Minimal polynomials (bit d is the coefficient of x^d)
   :header-rows: 1

   * - j
     - 1
     - 3
     - 5
     - 7
     - 9
     - 11
     - 13
     - 15
   * - m_j
     - 0x409
     - 0x40F
     - 0x50D
     - 0x7F9
     - 0x4AF
     - 0x435
     - 0x46F
     - 0x5AB

Syndrome S_i (i = 1 to 16) is b_j(alpha^i), with j the odd part of i
(S1, S2, S4, S8 and S16 from b_1, S3, S6 and S12 from b_3, S5 and S10
from b_5, S7 and S14 from b_7, and S9, S11, S13 and S15 from their own
remainders). The evaluation is a fixed linear map, sum over d of
b_j[d] alpha^(i d), computed in one clock.

Field arithmetic is in the polynomial basis of x^10 + x^3 + 1, alpha = x,
bit d of a field element being the coefficient of x^d.

Error locator
-------------

The locator is found by the reformulated inversionless Berlekamp-Massey
algorithm with the odd iterations removed, because every odd iteration of a
binary BCH code has a zero discrepancy. Each of the t = 8 steps takes one
clock. The algorithm works on two arrays of 3t + 1 = 25 field elements,
delta and theta, a field element gamma and a signed counter k:

* Start: delta_i = theta_i = S_(i+1) for i = 0 to 15, delta_i = theta_i = 0
  for i = 16 to 23, delta_24 = theta_24 = 1, gamma = 1, k = 0.
* Each step, for i = 0 to 24, with elements beyond index 24 taken as 0:
  delta_i becomes gamma delta_(i+2) + delta_0 theta_(i+1).
* In the same step, when delta_0 is not zero and k >= 0, theta_i becomes
  delta_(i+1), gamma becomes delta_0 and k becomes -k. Otherwise theta and
  gamma are kept and k becomes k + 2. All right-hand sides are the values
  before the step.

After the eighth step the locator coefficients are lambda_i = delta_(8+i) for
i = 0 to 8. Its degree is the highest i with lambda_i not zero (0 when only
lambda_0 is not zero). When any of delta_17 to delta_24 is not zero, the
locator would need more than t + 1 coefficients, and the decode fails with
``HDR_FAIL_BCH``. The coefficients differ from those of the textbook
algorithm by one common nonzero factor, which changes no root.

Chien search
------------

A root alpha^(-e) of the locator marks an error at the coefficient of x^e,
which is position i = n - 1 - e. Position i is therefore in error when

   sum over d of lambda_d alpha^((1023 - n) d) alpha^((i + 1) d) = 0.

The search first multiplies each coefficient by alpha^((1023 - n) d), with the
constant chosen by the code length, so that the positions of both lengths
start at alpha^1 and one circuit serves both. It then tests positions 8c to
8c + 7 in clock c, for n/8 clocks. Register R_d starts at
lambda_d alpha^((1023 - n) d), position 8c + p (p = 0 to 7) is in error when
the sum over d of R_d alpha^((p + 1) d) is zero, and R_d is multiplied by
alpha^(8d) after each clock. Roots among the 1023 - n positions removed by
shortening are never tested, so they show as a root count below the degree.

Correction and checks
---------------------

The error flags of each clock are added to the decided bits of the same
eight positions, and the corrected bits go at once into a second set of
remainder registers, into the CRC register and into the corrected word. The
corrected word has zero syndrome exactly when all eight remainders are zero.
The CRC register starts at 0xFFFF and takes the corrected bits of positions
0 to k - 17 in order (10 clocks for the short header, 19 for the long one),
one bit at a time by the rule of the Waveform section. It is compared with
positions k - 16 to k - 1, position k - 16 being its most significant bit.

The checks are made in the order of the table below, and the first that fails
gives the status. On a failure every other field of ``result`` is zero.

.. list-table:: Status
   :header-rows: 1

   * - status
     - condition
   * - ``HDR_FAIL_BCH``
     - a locator coefficient above degree 8 is not zero
   * - ``HDR_FAIL_ROOTS``
     - the number of roots found differs from the locator degree
   * - ``HDR_FAIL_SYND``
     - the corrected word has a nonzero remainder
   * - ``HDR_FAIL_CRC``
     - the CRC of the corrected header bits differs from the CRC field
   * - ``HDR_FAIL_FIELD``
     - constellation 3, L of 0 or guard echo 3
   * - ``HDR_FAIL_ECHO``
     - FFT size echo differs from log2n - 8 (log2n - 5 when log2n is below
       8), or guard echo differs from ``ctx.guard``
   * - ``HDR_OK``
     - every check holds

When no coefficient above degree 8 is set and the root count equals the
degree, the corrected word has been a codeword in every test, so
``HDR_FAIL_SYND`` is a safeguard that the test vectors do not reach.

Result
------

.. list-table::
   :header-rows: 1

   * - field
     - content when the status is ``HDR_OK``
   * - ``status``
     - ``hdr_status_e``
   * - ``constellation``
     - header bits 0 and 1, bit 0 most significant
   * - ``num_data``
     - header bits 2 to 9 (L), bit 2 most significant
   * - ``fft_code``
     - header bits 10 and 11
   * - ``guard``
     - header bits 12 and 13
   * - ``frame_count``
     - header bits 14 to 29, bit 14 most significant
   * - ``info``
     - header bits 0 to k - 17, bit 0 in ``info[151]``. The short header
       fills ``info[151:72]`` and ``info[71:0]`` is zero
   * - ``corrected``
     - number of corrected positions, 0 to 8

Timing
------

One decode at a time is run. ``result_valid`` rises 15 + 2n/8 clock edges
after the edge at which the last soft value is accepted: 59 for n = 176 and
77 for n = 248.

.. list-table::
   :header-rows: 1

   * - step
     - clocks
   * - combining pipeline and decision
     - 2
   * - syndrome remainders
     - n/8
   * - syndrome evaluation and locator start
     - 1
   * - locator steps
     - 8
   * - Chien premultiplication
     - 1
   * - Chien search
     - n/8
   * - correction, second remainders and CRC
     - 2
   * - status and result
     - 1

The longest path runs from the registered position through the 248-way
accumulator read and the adder into the accumulators. A locator step is one
10 x 10 field multiplication followed by an XOR of two terms, and a Chien test
is a constant multiplication followed by a nine-term XOR and a zero test.

Clear, reset and restart
------------------------

``clear`` stops a decode in any step and no result is delivered for it.
``soft_ready`` falls in the clock after ``clear`` and stays low until the
next ``start``. The accumulators keep their contents until the next
``start`` clears them. A ``start`` during a decode abandons it the same way
and begins the new decode, so only the new one delivers a result. ``clear``
takes priority over ``start`` in the same clock. After reset the decoder is
idle and accepts ``start`` in the first clock.

Structure
---------

.. list-table::
   :header-rows: 1

   * - module
     - content
   * - ``lgn_header_decoder``
     - sequence, correction, CRC, field checks and result
   * - ``lgn_hdr_combiner``
     - soft input, 248 accumulators (flops, 2,480 bits) and decision
   * - ``lgn_bch_remainder``
     - eight remainder registers, eight bits per clock (two instances)
   * - ``lgn_bch_sibm``
     - locator array of 25 cells, degree and overflow
   * - ``lgn_bch_chien``
     - premultiplication and eight root tests per clock
   * - ``lgn_bch_pkg``
     - field multiplication, remainder step and syndrome evaluation
   * - ``lgn_bch_tables_pkg``
     - minimal polynomials and constant powers of alpha, generated by
       scripts/gen_bch_tables.py

Verification
------------

The testbench ``tb_header_decoder`` reads vectors written by its
``prepare.py``, which encodes random headers with a correct CRC using the
galois package's (version 0.4.11, whose decoder reports the error count)
BCH(1023, 943) code over GF(2^10) with x^10 + x^3 + 1,
shortened to 176 or 248 bits. Errors are placed at random, at both ends of
the codeword, or as 9 to 19 errors. Soft values have random magnitudes, and
at N = 512 and 1024 some copies of a position disagree while their sum
keeps the intended decision, and some sums are zero. Further cases are
words within distance 8 of a codeword whose CRC is wrong, headers with an
illegal field, headers whose echoes differ from the context, positions
without a value at log2n = 5 and 6, and words found by search whose locator
overflows. The expected result is the galois decode of the decided word
followed by the checks above. When galois finds no codeword, the expected
cause (``HDR_FAIL_BCH``, ``HDR_FAIL_ROOTS`` or ``HDR_FAIL_SYND``) comes from
a Python model of the Error locator and Chien search sections, with the
syndromes computed directly as r(alpha^i) and the roots found by evaluating
the locator at every position. Every field of every result is compared, and
a result with status ``HDR_OK`` whose information differs from the header
sent is counted as a miscorrection that passed the CRC.

The soft values arrive with random gaps. Some cases are interrupted by
``clear``, by a reset or by a new ``start`` at a random clock and then run
again, after a reset from the first clock out of reset. No result may
appear for an interrupted decode. The latency is checked on every result
and printed as ``LATENCY n=<n> <clocks>``.

.. list-table:: One run of 918 cases (the simulator, seed 1)
   :header-rows: 1

   * - result
     - count
   * - ``HDR_OK`` (0 to 8 corrected at both lengths)
     - 636
   * - ``HDR_FAIL_BCH``
     - 6
   * - ``HDR_FAIL_ROOTS``
     - 140
   * - ``HDR_FAIL_SYND``
     - 0
   * - ``HDR_FAIL_CRC``
     - 70
   * - ``HDR_FAIL_ECHO``
     - 33
   * - ``HDR_FAIL_FIELD``
     - 33
   * - miscorrections that passed the CRC
     - 0
   * - interrupted by clear, reset and start
     - 33, 33, 32

Every result matched. The run also passed with seeds 1 to 8 with the
decoder started from a random state, and under Verilator.
