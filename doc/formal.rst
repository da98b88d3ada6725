Formal verification
===================

Three invariants of the receiver are checked with SymbiYosys on small builds
of the units that decide them: the order of the output stream, the frozen gain
window of the AGC and the check behind a good header. Each proof has its own
``.sby`` file and a property wrapper in ``formal/``. The wrapper instantiates
the unit at a formal build size, drives its inputs freely under the
assumptions listed below and states the property as immediate assertions.
Every property is also written as concurrent SVA, which runs in the
simulator on the unit and top-level testbenches. The table below gives which
checks are full proofs and which are bounded.

The proofs read the RTL with ``FORMAL`` and ``SYNTHESIS`` defined.
``SYNTHESIS`` leaves out the concurrent assertions at the end of each unit,
because the formal front end does not take implications or ``$stable``.
None of the proven units uses the RAM wrapper, so the wrapper was left
unchanged and has no formal mode.

Running
-------

``make formal`` runs the default tasks of every proof file, which are all
tasks except ``distance_32`` and ``reach_32`` of ``header.sby``, and fails on
any failed, undecided or timed-out task (600 s per proof file). ``make formal-twins``
runs the concurrent twins in the simulator. Results go to ``build/formal/``.
The whole ``make formal`` takes about two minutes.

.. list-table::
   :header-rows: 1

   * - proof file
     - task
     - unit
     - build
     - engine
     - result
     - time
   * - ``agc.sby``
     - ``in10``, ``in16``
     - ``lgn_agc``
     - IN_W 10 and 16
     - abc pdr
     - full proof
     - 13 s, 21 s
   * - ``output_order.sby``
     - ``order_32``, ``order_64``
     - ``lgn_output``
     - N 32 and 64
     - smtbmc yices, k-induction
     - full proof, induction depth 3
     - 53 s, 50 s
   * - ``output_order.sby``
     - ``close_32``
     - ``lgn_output``
     - N 32
     - abc bmc3
     - bounded, 12 clocks
     - 41 s
   * - ``header.sby``
     - ``good_32``
     - ``lgn_header_decoder``
     - N 32, short code
     - abc bmc3
     - bounded, 90 clocks
     - 26 s

Output order
------------

The order of the output stream is decided by the pass scheduler, which
issues whole symbols in order, and by the output unit, which must pass every
beat on once and in order and close a cut frame with the right beat. The
proof covers the output unit. The pass scheduler and the pass pipeline are
replaced by a source in the wrapper that follows the specified sequence:
frames of 1 to 3 data symbols, each with its data carriers in increasing c,
the frame start flag on the first beat and ``last`` on the last data carrier
of symbol L. The source offers beats at any time and holds a beat until it
is taken. At any point between beats it can cut the frame, raising
``close_req`` for one clock with either cut status, and then waits for
``close_done``. It can also request a close with no frame in progress.
``m_axis_tready`` is free. ``clear`` is held low.

The order proof tracks one beat, picked freely during reset, and counts the
beats taken in and sent out. When the output sends its data beat with the
tracked number, its ``tuser`` and ``tlast`` must equal those of the tracked
beat as taken in. Because the tracked number is free, this holds for every
beat, so no beat is lost, duplicated or reordered, and the frame start flag
and ``tlast`` reach the output where the source put them. The proof closes
by k-induction with these strengthening assertions:

* beats taken in minus beats sent equals the FIFO count plus one when the
  output register holds a data beat,
* the write pointer equals the read pointer plus the count, and the count is
  at most 32,
* every FIFO entry between the pointers has end status 0, and the closing
  status is not 0 outside ``ST_RUN``,
* the tracked beat, while inside the unit, sits in the output register or in
  the FIFO slot its number gives, with the recorded ``tuser`` and ``tlast``.

The closing beat is checked only to a depth of 12 clocks (``close_32``), so
it covers cuts after the first few beats of symbol 1. Its checks are that a
beat with a nonzero end status is the closing beat of a cut frame that had
beats, is sent after every data beat of the frame, carries ``tlast``, the
erasure flag, the requested status, the constellation of the frame and the
position the source would have sent next, and that ``close_done`` comes
after it. The frame start flag is checked against the frame state in the
same task. Deeper runs did not finish within five minutes, and no inductive
form of these checks was written.

Not covered: the pass scheduler itself, whole-symbol cuts (the source can cut
anywhere, which is more general), ``clear``, and frames longer than three
symbols.

AGC frozen window
-----------------

The wrapper drives every input of one ``lgn_agc`` freely after a reset in the
first clock. The only assumption is the unit's own, that samples are at
least four clocks apart. Two properties are proved for every reachable state:
no ``gain_update`` in the clock after one where ``freeze`` is high, and
``gain_code`` unchanged between two consecutive clocks with ``freeze`` high. The window
lengths, steps and levels do not enter, so IN_W 10 and 16 cover the shipped
builds.

Good header
-----------

The wrapper drives ``start``, ``clear`` and the guard of the frame context
freely, at N = 32, which selects the short code (176 bits). The soft
combiner is replaced by a free word: after each ``start`` it delivers any
176-bit hard decision once, at any later time, and holds it. The syndrome
stage, the control of the locator and Chien search, the correction and the
checks run on that word as built. The locator's degree and overflow flag and
the root bytes of the Chien search are cut to free values, with the degree
at most 8, so the result holds for any output of the Galois field arithmetic.
That arithmetic is covered by the unit testbench against its model.

A checker bound into the decoder states the properties on its internal
signals:

.. list-table::
   :header-rows: 1

   * - property
     - statement
     - task
   * - ``a_good_codeword``
     - a result with status ``HDR_OK`` has a zero remainder of the corrected
       word by every minimal polynomial and a CRC equal to the received CRC
       field
     - ``good_32``
   * - ``a_good_all_bytes``
     - a result with status ``HDR_OK`` follows the correction of every byte
       of the code word since the Chien search was loaded
     - ``good_32``
   * - ``a_byte_order``
     - corrected bytes come with indices 0 to the last byte in order, and the
       last flag marks exactly the last byte
     - ``good_32``
   * - ``a_good_distance``
     - a result with status ``HDR_OK`` differs from the received word in at
       most eight positions, and in exactly as many as its correction count
     - not proved, simulation only

The check is bounded at 90 clocks. A decode takes about 60 clocks from
``start`` to the result, so the bound covers the first header after reset and
a second one started during or after it. That a good result is reachable
within the bound has not been shown formally: the cover task ``reach_32``
did not finish within five minutes, so ``make formal`` runs only
``good_32``. The same checks pass in simulation on the 424 good headers of
the unit testbench. An unbounded proof with abc pdr did not close within ten
minutes and is not run.

``a_good_distance`` is in the checker (task ``distance_32``, macro
``HEADER_DISTANCE``) but is not run by ``make formal``: the bounded check
stopped at 61 clocks, before the first possible result, because the solver
does not finish the population count over the symbolic word. It is checked
in simulation only. The long code (N of 512 and above) is not proved, and the
field and echo checks are not part of the property.

Checks in simulation
--------------------

The concurrent twins are bound into the units by ``formal/lgn_twin_binds.sv``
and ``formal/lgn_header_decoder_check.sv`` (listed in ``formal/twins.f``), so
they run in every testbench that contains the unit without any change to
the testbench.

.. list-table::
   :header-rows: 1

   * - assertion
     - unit
     - statement
   * - ``a_no_update_frozen``
     - ``lgn_agc`` (in the unit)
     - no ``gain_update`` in the clock after ``freeze`` is high
   * - ``a_gain_held_frozen``
     - ``lgn_agc``
     - ``gain_code`` stable across consecutive frozen clocks
   * - ``a_order_start``
     - ``lgn_output``
     - the first beat of a frame is symbol 1, carrier 1, with the frame start
       flag
   * - ``a_order_next``
     - ``lgn_output``
     - every later beat is the next data carrier after the previous beat
   * - ``a_order_last``
     - ``lgn_output``
     - ``tlast`` with end status 0 falls on carrier K - 2
   * - ``a_order_closing``
     - ``lgn_output``
     - a beat with a nonzero end status carries ``tlast`` and the erasure flag
   * - ``a_ok_is_codeword``
     - ``lgn_header_decoder`` (in the unit)
     - as ``a_good_codeword``
   * - ``a_good_codeword``, ``a_good_all_bytes``, ``a_good_distance``,
       ``a_byte_order``
     - ``lgn_header_decoder``
     - as in the proof

The order checks take K from ``frame_log2n`` at the time a beat is sent,
which the receiver holds for the frame being sent. The output unit's own
testbench changes ``frame_log2n`` as soon as it queues the next frame, so
``make formal-twins`` runs the order checks in the top-level tests
``e2e_256_g16``, ``b2b_frames``, ``dp_reset_stall`` and ``hdr_errors``, and
the AGC and header checks also in their unit testbenches.
