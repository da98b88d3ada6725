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

``make formal`` runs the default tasks of every proof file and fails on any
failed, undecided or timed-out task (600 s per proof file). Tasks not run by
default are ``order_32`` and ``close_64`` of ``output_order.sby``,
``distance_32``, ``reach_32``, ``first_32`` and ``first_512`` of
``header.sby``, and ``symbols_cover_32`` and ``joint_cover_32`` of
``sched_order.sby``. ``order_32`` is left out because ``close_32`` asserts the
same order checks with the same strengthening at the same size. ``make
formal-twins`` runs the concurrent twins in the simulator, and ``make
formal-first`` runs the two ``first`` tasks. Results go to ``build/formal/``.
The table gives the wall-clock time of each task in one run of ``make
formal``, where the tasks of one proof file run side by side. That run took
2 min 5 s in all, with 188 s of processor time, on a machine that other
jobs loaded about three times over.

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
     - 3 s, 4 s
   * - ``output_order.sby``
     - ``order_64``
     - ``lgn_output``
     - N 64
     - smtbmc yices
     - full proof, induction depth 3
     - 18 s
   * - ``output_order.sby``
     - ``close_32``
     - ``lgn_output``
     - N 32
     - smtbmc bitwuzla
     - full proof, induction depth 1
     - 23 s
   * - ``header.sby``
     - ``good_32``, ``good_512``
     - ``lgn_header_decoder``
     - N 32 (short code) and 512 (long code)
     - abc bmc3
     - bounded, 90 and 110 clocks
     - 18 s, 28 s
   * - ``sched_order.sby``
     - ``symbols_32``
     - ``lgn_pass_scheduler``, ``lgn_seq_flush``, ``lgn_seq_slots``
     - N 32
     - abc bmc3
     - bounded, 26 clocks
     - 57 s
   * - ``sched_order.sby``
     - ``joint_32``
     - as ``symbols_32`` with ``lgn_output``
     - N 32
     - abc bmc3
     - bounded, 26 clocks
     - 66 s
   * - ``sched_order.sby``
     - ``lost_close_32``
     - as ``symbols_32``, steered
     - N 32
     - smtbmc yices
     - bounded, 40 clocks
     - 63 s

Outside ``make formal``, ``order_32`` passes by induction of depth 3 with
smtbmc yices, and ``close_64`` passes by induction of depth 1 with smtbmc
bitwuzla (82 s).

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
``m_axis_tready`` is free. ``clear_next`` is held low, so the unit's
``clear`` stays low.

The order proof tracks one beat, picked freely during reset, and counts the
beats taken in and sent out. When the output sends its data beat with the
tracked number, its ``tuser`` and ``tlast`` must equal those of the tracked
beat as taken in. Because the tracked number is free, this holds for every
beat, so no beat is lost, duplicated or reordered, and the frame start flag
and ``tlast`` reach the output where the source put them. The proof closes
by k-induction with these strengthening assertions:

* beats taken in minus beats sent equals the FIFO count plus one when the
  output register holds a data beat,
* the write pointer equals the read pointer plus the count, wrapped at the
  FIFO depth, the count is at most the depth, and the read pointer lies below
  it,
* every FIFO entry between the pointers has end status 0, and the closing
  status is not 0 outside ``ST_RUN``,
* the tracked beat, while inside the unit, sits in the output register or in
  the FIFO slot its number gives, with the recorded ``tuser`` and ``tlast``.

The unit's FIFO depth is a parameter (48 beats in the product). Both tasks
instantiate the unit with a FIFO of 12 beats, which, like 48, is not a power of
two, so the pointers' wrap is proved, and the proof stays small. With 48
beats the induction did not end within the 600 s limit.

The closing beat and the frame start flag are proved in task ``close_32``,
which adds these checks to the order proof at N = 32. A beat with a nonzero
end status must be the closing beat of a cut frame that had beats, be sent
after every data beat of the frame, and carry ``tlast``, the erasure flag,
the requested status, the constellation of the frame and the position the
source would have sent next. ``close_done`` must come after it, with no frame
left open at the output. The frame start flag is checked against the frame
state at the output. The proof closes by induction of depth 1 with these
further strengthening assertions:

* the unit leaves ``ST_RUN`` only while the source waits for a close, and
  while it waits the unit is in ``ST_RUN`` exactly when ``close_done`` is
  high,
* the unit's open flag of the input side equals the source's view of the
  frame, except after a cut, when it stays set with the unit empty until the
  next beat,
* while a frame is open, the last position taken in is a data carrier, the
  source's next position (or the cut position) follows it, and its
  constellation is the frame's,
* from ``ST_NEXT`` on the FIFO is empty, the next carrier and its residue
  modulo 12 follow the last carrier, and the output register holds the
  closing beat exactly in ``ST_SEND``,
* the closing status, the beat count at the cut and the closing flag seen at
  the output agree with the source,
* along the output register and the FIFO in order, every beat's frame start
  flag is set exactly when the beat before it ended a frame, the frame state
  after the last beat equals the source's, and ``open_count`` equals the
  frames begun in the unit plus the one open at the output.

Not covered: the pass scheduler itself (see Output order at the pass
scheduler below), whole-symbol cuts (the source can cut anywhere, which is
more general), ``clear``, frames longer than three symbols.

Output order at the pass scheduler
----------------------------------

The order of the symbols within a frame, the erasures, the end of a frame
and the request for a closing beat are decided by the pass scheduler. This
check takes ``lgn_pass_scheduler``, the flush steps (``lgn_seq_flush``) and
the slot allocation (``lgn_seq_slots``) as built, at N = 32, in two
wrappers. ``lgn_sched_order_formal`` adds the output unit as built and
checks the stream at the output port. ``lgn_sched_symbol_formal`` replaces
the output unit by a model of the behaviour that its own proofs establish,
takes each symbol in one transfer and checks the stream at the output
unit's input. The second wrapper reaches the same events in fewer clocks,
because a symbol of 21 or 22 data carriers counts as one step.

Both wrappers share ``lgn_sched_env``, which stands for the rest of the
receiver:

* Sequencer. A candidate is taken only while no flush is under way. Its
  preamble job takes the next slot in turn once the slot is free, every
  earlier transform is done and no symbol of the other frame of the same
  parity is queued. The preamble slot is freed after its transform. The
  candidate is then judged (``frame_new``) or rejected. The signaling job
  follows, and the header result comes at any time after the signaling
  pass has reported done, good with L from 1 to 3 and any constellation, or
  failed. After a good header the data jobs 1 to L are pushed in order,
  each when its slot is free and the queue has room. At any point of the
  data phase the frame can be cut instead, at the next symbol or the one
  before, with END_CUT_OVERRUN or END_LOST_LOCK. A datapath reset or skew
  flush can be requested in any clock. The environment issues no early data
  job (Sequencer, Early data jobs): every job waits for its slot, so the
  slot unit's claim is never used and the proofs say nothing about it. The
  claim is checked by the assertions of ``lgn_seq_slots`` and of the top
  level in simulation.
* Transforms and pilot reports. Transforms complete in job order, and
  pilot reports follow in transform order for every job but a preamble,
  each with a free quality mark. The slot descriptors are written as the
  sequencer and the pilot report write them.
* Lock supervisor and registers. ``tail_wait`` and ``tail_erase`` are free
  in every clock, so the held last symbol is covered with any hold time.
  ITERATIONS and TIME_INTERP are free in every clock. The pilot slope and
  SNR of a report take one of two values each, and SNR_LOW and PHASE_JUMP
  are fixed, because they only decide the window-move erasure, which can
  add erasures but never remove one.
* Pass pipeline. A pass is accepted while the pipeline is idle and holds
  fewer than two symbols. A final pass of a data symbol leaves that symbol
  in the pipeline, and its beats reach the output unit in order at free
  times with the pass's erase flag, frame start flag on carrier 1 and
  ``last`` on carrier K - 2 of a symbol with ``frame_end``. A pass reports
  done at a free time, but only once every symbol handed over before it has
  left the pipeline. The pipeline holds fewer beats than a symbol has data
  carriers at every supported size (about 60 against 193 at N = 256), so
  the reads of a pass cannot all return while an earlier symbol still waits
  for the output. At N = 32 this is an assumption of the model.

The free pipe leaves out what the pass pipeline computes: the LLRs and CSI
of the beats, the signaling symbol's soft bits, and the estimate that the
re-estimation passes write back. It also leaves out the pipeline's real
latency and depth (it holds at most two symbols and takes no pass while it
holds two), and the order of the beats within a symbol, which the pass
pipeline's own testbench checks. A clear never meets a pass in the
pipeline, because the flush waits until the scheduler has drained.

Each data beat carries its frame's number in the CSI field, which the
output unit passes through unchanged, so the checks know the frame of every
beat. The checks, as immediate assertions:

.. list-table::
   :header-rows: 1

   * - assertion
     - wrapper
     - statement
   * - ``a_start``, ``a_next``
     - both
     - a frame starts with symbol 1, carrier 1 and the frame start flag, and
       every later beat (closing beat included) is the next data carrier of
       the frame
   * - ``a_frame_good``
     - both
     - every data beat belongs to a frame with a good header, the one open
       at the output, with its constellation
   * - ``a_length``
     - both
     - no symbol past L, and ``tlast`` with end status 0 exactly on carrier
       K - 2 of symbol L
   * - ``a_erased_by_mark``
     - both
     - every beat of a symbol whose mark is bad is an erasure
   * - ``a_erased_whole``
     - port
     - the erasure flag is the same on every beat of a symbol
   * - ``a_closing``, ``a_closing_cut``, ``a_closing_flush``
     - port
     - a closing beat has ``tlast``, the erasure flag and the frame's
       constellation. With END_CUT_OVERRUN or END_LOST_LOCK it is carrier 1
       of the next symbol of a frame cut with that status, and with
       END_CUT_FLUSH it comes while a flush waits for it
   * - ``a_close_drained``, ``a_close_cut``
     - input
     - a close is taken only when no symbol is left in the pipeline, and a
       close of an open frame with a cut status carries the status of that
       frame's cut
   * - ``a_cut_closing``
     - input
     - a cut frame whose last symbol before the cut has been taken in has a
       close pending until the close is taken
   * - ``a_flushed``
     - both
     - when ``clear`` is asserted no frame is open, and the pipeline and the
       output unit are empty
   * - ``a_tag_free``
     - port
     - a frame number is given again only when no beat of its last frame
       remains, so the records stay valid

A failed header sends nothing because its frame pushes no data job and the
pipeline sends no beat of a signaling pass.

Both checks are bounded, with abc bmc3: ``joint_32`` and ``symbols_32``
hold for every run of up to 26 clocks from reset. The cover tasks
``joint_cover_32`` and ``symbols_cover_32`` show what the bounds contain.
At the input of the output unit the first symbol is taken in at clock 21
(also as an erasure, and as the last symbol of a frame with L = 1), a close
of a cut frame with a frame open at clock 24, and a flush close and a held
last symbol at clock 25. No second frame reaches the output unit within 26
clocks. At the output port the first beat is sent at clock 23, and no
frame end or closing beat comes within 28 clocks, so ``joint_32`` checks
only the first beats of a frame and their agreement with the scheduler's
flags. The solver's time doubles with every further clock, so the bounds
cannot be raised much.

The bounds of these two checks are too short for a fault that a steered
run found in 38 clocks. Task ``lost_close_32`` steers the model (no reject,
good headers and marks, transforms, reports, passes and beats without
delay, ITERATIONS 0, TIME_INTERP off, no tail wait and no flush) and checks
it to 40 clocks. The cuts, the frame lengths, the output's readiness and the
length of its closes stay free. Before the fix it failed
``a_cut_closing``: frame A was cut while its last symbol waited for the
output, and the signaling pass of frame B ran. The scheduler then requested
A's closing beat and waited in ``P_CLOSE`` until the output had sent it. B's
header arrived, its data jobs were pushed and B was cut during that wait.
The cut set ``close_wait`` again, and the end of A's close cleared it, so
B's close was lost, B's symbols before its cut left without a closing beat,
and the next frame started inside B's open frame. In the receiver this
needs A's close to outlast B's header and cut, as a long output stall does
when it cuts both frames by overrun. The scheduler now keeps the close
pending when a cut arrives during ``P_CLOSE``, and ``lost_close_32`` passes
as part of ``make formal``.

An unbounded run with abc pdr on the input-level wrapper, before the pipeline
model waited for earlier symbols and the header for the signaling pass, did
not converge within 9 minutes, and an induction was not closed. Not covered:
frames longer than three symbols, more than one FFT size, a hardware reset
after the first clock, the sequencer's own timing, which the wrapper
replaces, and the pipeline's beat order within a symbol, which its own
testbench covers.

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
freely, at N = 32, which selects the short code (176 bits), and at N = 512,
which selects the long code (248 bits). The soft combiner is replaced by a
free word: after each ``start`` it delivers any hard decision once, at any
later time, and holds it. The syndrome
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
     - ``good_32``, ``good_512``
   * - ``a_good_all_bytes``
     - a result with status ``HDR_OK`` follows the correction of every byte
       of the code word since the Chien search was loaded
     - ``good_32``, ``good_512``
   * - ``a_byte_order``
     - corrected bytes come with indices 0 to the last byte in order, and the
       last flag marks exactly the last byte
     - ``good_32``, ``good_512``
   * - ``a_good_distance``
     - a result with status ``HDR_OK`` differs from the received word in at
       most eight positions, and in exactly as many as its correction count
     - not proved, simulation only

The checks are bounded, at 90 clocks for the short code and 110 for the
long one. With the reset in the first clock, the earliest result of any
status comes at clock 61 on the short code and at clock 79 on the long one,
as found by ``make formal-first``, whose bounded runs assert that no result
comes and must fail. Each bound
therefore covers the first header after reset and a second one started
during or after it. That a good result is
reachable within the bound has not been shown formally: the cover task
``reach_32`` did not finish within five minutes, so ``make formal`` runs
only ``good_32`` and ``good_512``. The same checks pass in simulation on the
good headers of the unit testbench. An unbounded proof with abc pdr did not
close within ten minutes and is not run.

``a_good_distance`` is in the checker (task ``distance_32``, macro
``HEADER_DISTANCE``) but is not run by ``make formal``: the bounded check
stopped at 61 clocks, before the first possible result, because the solver
does not finish the population count over the symbolic word. It is checked
in simulation only. The field and echo checks are not part of the property.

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

The frame sequence checked at the pass scheduler has a twin of its own,
``formal/lgn_frame_order_check.sv``, bound into ``lgn_cofdm_rx`` by
``formal/lgn_frame_order_bind.sv``. Both files are in the top-level
testbench's file list, so the twin runs in every top-level test. It records
each data symbol handed to the pass pipeline for its final pass (symbol,
erase flag, mark, ``frame_end`` and the L of its frame's header) and
compares every beat at the output port with the oldest symbol not yet
sent:

.. list-table::
   :header-rows: 1

   * - assertion
     - statement
   * - ``a_frame_first``, ``a_frame_next``
     - a frame starts with symbol 1, carrier 1 and the frame start flag, and
       every later beat is the next data carrier
   * - ``a_frame_handed``
     - every data beat belongs to the oldest symbol handed over and not yet
       sent, with its erase flag and in the frame open at the port
   * - ``a_frame_length``
     - no symbol past L, and ``tlast`` with end status 0 exactly on carrier
       K - 2 of symbol L
   * - ``a_frame_erased_mark``, ``a_frame_erased_whole``
     - a symbol with a bad mark is sent as erasures, and the erasure flag is
       the same on every beat of a symbol
   * - ``a_frame_closing``, ``a_frame_closing_cut``, ``a_frame_closing_flush``
     - a closing beat ends an open frame with ``tlast`` and the erasure flag,
       at carrier 1 of the next symbol with the status of the frame's cut,
       or with END_CUT_FLUSH during a flush
   * - ``a_frame_closed_at_clear``
     - when ``clear`` is asserted no frame is open at the port and no handed
       symbol is left

The twin ran in the 73 tests of the main and lock lists of the top-level
tests on cce7375 (``make test ONLY=...`` with their names) and failed in
none. With the erasure check inverted in a copy it failed in
``dp_reset_stall``.

The strengthening assertions of the order and close proofs refer to the
wrapper's source, so they have no twins. ``a_closed`` has none either: its
part that the output alone decides, no open frame at ``close_done``, is not
yet checked in simulation.

Mutant miters
-------------

``formal/lgn_agc_mutant_miter.sv`` and ``formal/lgn_hdr_combiner_mutant_miter.sv``
prove mutants 28 and 41 of the mutant table equivalent to the design. Each
holds the unit and a copy with the mutated reset value side by side.
``scripts/mutant_equiv.py`` writes the copy and runs the proof, and the
mutants document gives the lemmas and figures.

Equivalence of split modules
----------------------------

A module that is split into several files without a change of behaviour is
proved equal to the module before the split. ``make equiv-refactor`` takes
the RTL of the commit before the split and of the split itself from the
repository, synthesizes the old module, and proves the netlist against the
new RTL as reference. The claim is that every power-up state of the old
netlist, after one clock of reset, behaves at the ports as some power-up
state of the new RTL. Registers are matched freely, not one to one. A check passes only with exit code 0, and a
difference leaves its trace in ``build/equiv_refactor/<module>/out/``. The
modules are taken at their default parameters.

.. list-table::
   :header-rows: 1

   * - module
     - before the split
     - split
     - result
     - time
   * - ``lgn_sequencer``
     - dc1160c
     - c754c12
     - equivalent
     - 149 s
   * - ``lgn_pilot_report``
     - eca96c8
     - 8a4eadb
     - undecided, budget spent
     - 900 s, 1500 s
   * - ``lgn_pilot_interp``
     - 8a4eadb
     - e270d43
     - undecided, budget spent
     - 900 s, 1500 s
   * - ``lgn_demapper``
     - e270d43
     - 50026dd
     - equivalent
     - 511 s
   * - ``lgn_xcorr``
     - 0866e0a
     - 53b966f
     - undecided, budget spent
     - 900 s, 900 s
   * - ``lgn_sequencer``, timeline part
     - 0a183df
     - 243e5b3
     - equivalent
     - 60 s

Times are wall-clock times of ``make equiv-refactor-<module>`` with two
threads on a loaded machine. The sequencer was split twice, and the second
split is run as ``make equiv-refactor-lgn_sequencer.timeline``. An undecided check is not a pass: the checker
found no relation between the registers of the two designs within its
budget, and found no difference either. The undecided modules were run twice,
the second time with the budget given in the table (``EQUIV_WALL_S``). One
more run of the pilot interpolation that let registers without a reset be
chosen after the reset was also undecided after 900 s. The pilot report is compared with
eca96c8 rather than with the commit before it, because eca96c8 deepened the
queue of quality marks from one entry to four, which is a change of
behaviour. The reference of the cross-correlation holds an x constant, so
its second run let an x of the reference take any value.
