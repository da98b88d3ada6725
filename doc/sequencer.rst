Sequencer
=========

The sequencer owns the frame timeline. It takes detections from the
preamble detector, runs the acquisition steps in order, issues every FFT
job, allocates the symbol-buffer slots, schedules the passes of each symbol
and closes or clears the datapath when asked to. Every index below is a
sample-pair index as counted by the input pairing (32 bits, compared by
modular difference).

Configuration in use
--------------------

The FFT size and guard used for searching are held in the sequencer. They
follow the registers whenever the receiver is idle, that is, when no
candidate is being acquired and no detection is waiting. A valid write made
while idle therefore applies at once, and the detector restarts at the new
size. A write made while a candidate or a frame is in flight applies from
the next idle cycle, which comes at the latest when the last data symbol of
the frame has arrived.

The size and guard in use are registered from the register fields in every
idle clock. A FRAME write acts in its first access clock A, at whose end the
register changes. When the receiver is idle in clock A + 1, the new size
reaches the detector's and the sample buffer's ``log2n`` in clock A + 2.
Otherwise it reaches them in the clock after the first idle clock.

A configuration is valid when the guard code is not 3 and
8 <= log2 N <= log2 N_MAX (5 <= log2 N in formal builds with N_MAX below
256). An invalid configuration sets ``cfg_error`` (status register and an
event) and keeps the last valid one in use. Only the size and the guard are
checked. ITERATIONS and TIME_INTERP take the written value even in an
invalid write, and they are not captured with the frame context. The detector is enabled only
when the receiver is enabled, the configuration is valid and no datapath
reset is in progress.

Every job and slot descriptor carries the frame context captured when the
candidate was taken (log2 N, guard, frame parity) and, from the header on,
the constellation and L. No unit reads the size registers for a frame in
flight.

Acquisition
-----------

.. list-table::
   :header-rows: 1

   * - step
     - waits for
     - action
   * - take a detection
     - a detection at the head of the detector's queue that is not stale
     - hold it as the candidate
   * - capture the context
     - the next clock
     - capture the frame context with the opposite parity of the last frame,
       and the frame's lengths (N, G, G/8, N + G) from it
   * - preamble job
     - the preamble's N samples and one more buffered, a free slot, no FFT
       job outstanding, and no queued symbol of a frame with the same parity
     - set the NCO from the detection (anchor at the coarse position), then
       issue the FFT job with its window starting at the coarse position
   * - integer CFO search
     - the preamble job done
     - search request on the preamble's slot
   * - cross-correlation
     - an accepted search
     - request around the coarse position, the preamble slot is freed
   * - signaling job
     - an accepted cross-correlation, the signaling symbol's samples
     - FFT job and pass queue entry for symbol 0
   * - header
     - the header decoder's result
     - on a good header, L and the constellation enter the context
   * - data jobs
     - each symbol's samples and a free slot
     - FFT job and pass queue entry for symbols 1 to L in order

A detection is stale when its samples are no longer buffered (its position
plus the buffer depth, less N and a margin of 64 samples, has been passed by
the write index), or when it lies more than N/8 before the end of the last
frame whose header was good and which did not end in holdover (N of the
search size). The coarse position of a preamble that directly follows a frame can
fall a few samples before that frame's end, and the margin keeps such a
detection. After the timeline of a frame whose latest quality mark is bad
the second rule does not apply, so that a preamble that arrives early after
samples were lost in the frame's last symbol is kept. While a frame's
timeline runs in holdover, the second rule is replaced by a detection before
the end of the frame's signaling symbol (and the holdover rules of the
interface document), and it is restored when the frame returns to locked. Stale detections are dropped
from the queue in any state.
Other detections wait in the queue while a candidate or frame is in flight
and are taken in order once the timeline is idle, so a preamble that follows
a rejected candidate, a failed header or a short frame is still found while
it is buffered.

A rejected integer search or cross-correlation counts a false alarm. A
failed header sends nothing for the frame. Either way the sequencer returns
to the queue of detections.

The NCO is set only when no FFT job is outstanding, so the previous frame's
symbols are all transformed with their own frequency and anchor.

Frame timeline
--------------

With p the refined position of the preamble's useful part (from the
cross-correlation), the useful part of symbol s (s = 0 for the signaling
symbol) starts at u(s) = p + (s + 1)(N + G). The FFT window of the signaling
and data symbols starts a back-off of G/8 samples earlier, at u(s) - G/8, so
that a small late timing error stays inside the guard. The preamble window
starts at the coarse position itself, which is the NCO anchor.

The frame's end by its count, p + (L + 1)(N + G) + N, is computed from the
header in three clocks: a base, then the product of N + G and L in a stage of
its own, then the sum. The stale rule above waits for it.

The window start of the next job and the two indices it is judged by (the
pair after its last sample, and the write index at which it would be
overwritten) are registered from the timeline. A wait state therefore
decides in its second clock. A window move is applied in the clock after it
is decided, and the limits follow one clock later.

Sampling-clock tracking moves the window. The pilot estimator requests a
move of one sample, later or earlier, and the sequencer applies it between
two data jobs of the frame in progress. The start of the next job, every
later start, the frame's end by its count and the cumulative window shift
carried in each job and slot descriptor all move by one. A second request
before the first is applied cancels it if it goes the other way and is
dropped otherwise, and requests outside a frame's data symbols are dropped.
The shift starts at 0 for every frame.

A slot is allocated, lowest free first, in the clock in which the FFT
accepts the job, and its descriptor is written in the same clock with the
job's kind, symbol, pilot phase (s mod 4), cumulative window shift and frame
context. Its exponents, noise variances and bad flag are written as 0, and
the FFT's completion and the pilot report fill them later.

A job is issued once the pair after its last sample has been presented. If
the write index has come within 64 samples of overwriting the window's
first sample (at the buffer depth) when a data job is due, the frame is cut
at that symbol. An overrun reported by the sample buffer during a data job
cuts the frame at the symbol of the last job issued.

The last data symbol's job ends the timeline: searching resumes as soon as
its samples have arrived, while its processing goes on.

Holdover ending
---------------

While the lock supervisor is in holdover and the timeline is in its data
symbols, a detection that is not stale is taken from the queue as the next
candidate. The sequencer goes on issuing data jobs whose windows end before
the detection's position. At the first job whose window ends at or after
it, the frame is cut with the status END_LOST_LOCK (no overrun is counted),
and the candidate's context is captured as after a detection in searching.
If the frame reaches its last data symbol first, it ends normally and the
candidate follows. An overrun in the meantime cuts the frame with
END_CUT_OVERRUN, and the candidate still follows.

AGC freeze and step points
--------------------------

The AGC is frozen while a detection that is not stale waits in the queue,
from taking a candidate up to the signaling job, and while the header is
pending until the signaling symbol's last sample has arrived. Steps are
enabled freely while the timeline is idle and nothing waits. During data
symbols a step is enabled for the single sample pair at the start of each
guard interval, u(s) - G for s = 1 to L. The AGC's gain tags make such a
step invisible to the FFT. The top level also holds the AGC while the
preamble detector reports a run in progress (its ``busy`` output), which
covers the time from a plateau's first sample to the detection's arrival in
the queue.

Pass scheduling
---------------

Slots are allocated lowest free first. The signaling and data symbols enter
a queue of four in job order, and are processed from its head in that order.
Whether the head symbol is ready is registered, so a symbol that reaches the
head is judged from its second clock there.

* Every symbol waits for its FFT and for its pilot report, which writes the
  quality mark and the noise variance into its slot descriptor.
* The signaling symbol runs one final pass as soon as it is ready. The
  header decoder is started with the frame context when the pass is issued.
* Data symbol s runs once it is ready and, with time interpolation on,
  once the pilot report of symbol min(s + 3, L) of its frame is in (with the
  last transformed symbol in place of L when the frame was cut), because the
  pilot estimator needs the marks of the symbols ahead. It runs
  ``iterations`` + 1 passes, the last one final. A symbol with a bad mark
  runs the final pass only.
* The pass count is ITERATIONS as it reads in the clock in which the
  symbol's first pass is issued, and it holds for all of that symbol's
  passes, so a write applies from the next symbol to start. TIME_INTERP is
  read in every clock by the readiness rule above, so a write applies to
  the symbol at the head from the second clock after it.
* The final pass of data symbol s carries frame_start for s = 1 and
  frame_end for s = L. Every pass of a symbol with a bad mark carries the
  erase flag, so the symbol leaves as erasures.
* The slot is freed when the final pass reports done. Symbols at or past a
  cut are freed without a pass once their FFT is done.
* The descriptor sent with a pass of a cut frame carries the last
  transformed symbol in place of L, so the pilot estimator does not
  interpolate towards symbols that were never transformed.

A frame that was cut is closed once none of its symbols is left to run and
every data symbol already handed to the pass pipeline has reached the
output (the output unit reports the last data carrier, carrier K - 2, of
every symbol it takes). The sequencer then requests the closing beat with
the status of the cut, END_CUT_OVERRUN or END_LOST_LOCK.

Datapath reset and flush
------------------------

A datapath reset request from the registers, or a skew error from the input
pairing, starts a flush:

#. No new pass is started, and the detector is disabled.
#. The pass in progress finishes and its beats reach the output.
#. The output is asked to close an open frame with END_CUT_FLUSH and
   answers when the closing beat has been accepted (at once if no frame is
   open).
#. ``clear`` is asserted for two clocks. Every unit returns to idle and
   empties its buffers. Registers, counters and the event log are kept.

The input streams keep being accepted until ``clear``, which holds tready
low. A hardware reset clears everything at once.

Counters and events
-------------------

.. list-table::
   :header-rows: 1

   * - counter
     - counts
   * - detections
     - detections taken from the queue, stale ones included
   * - false alarms
     - rejected integer searches and cross-correlations
   * - overruns
     - frames cut for lost samples
   * - frames cut
     - closing requests while a frame is open
   * - erased
     - final passes sent as erasures

The counter strobes are registered before they leave the sequencer. The
lock supervisor registers the sequencer's event strobes, counts good and
failed headers and losses of lock, and logs the events (detect, header
result, false alarm, frame end, frame cut with its status, configuration
error, skew, lock loss, relock). Events that meet in one clock are queued and
logged one per clock in a fixed order.

Lock states
-----------

The lock supervisor's states, the causes of loss of lock and the rules of
holdover are specified in the interface document (Loss of lock and
holdover). The sequencer reads only whether the supervisor is in holdover,
for the stale rule and the holdover ending, and tells it when a candidate
passes the cross-correlation (with its coarse position), when a timeline
ends, when a frame is cut or ended in holdover, and N + G of the frame.
