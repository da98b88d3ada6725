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
event) and keeps the last valid one in use. ``cfg_error`` is registered in
every idle clock from the FRAME register and holds otherwise, so after a
write in clock A it shows from clock A + 2 when the receiver is idle in
A + 1, and a later valid write clears it the same way. CFG_ERROR is logged
only where ``cfg_error`` rises, so a run of invalid writes logs one event. Only the size and the guard are
checked. ITERATIONS and TIME_INTERP take the written value even in an
invalid write, and they are not captured with the frame context. The detector is enabled only
when the receiver is enabled, the configuration is valid and no datapath
reset is in progress.

Every job and slot descriptor carries the frame context captured when the
candidate was taken (log2 N, guard, frame parity) and, from the header on,
the constellation, L and the antennas left out of the frame (``ant_off``,
see Counters and events). No unit reads the size registers for a frame in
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
     - pair c + N + 1 presented (c the coarse position), its slot free (see
       Frame timeline), no FFT job outstanding, and no queued symbol of a
       frame with the same parity
     - set the NCO from the detection (anchor at the coarse position), then
       issue the FFT job with its window starting at the coarse position
   * - integer CFO search
     - the preamble job done
     - search request on the preamble's slot
   * - cross-correlation
     - an accepted search
     - request around the coarse position, the preamble slot is freed
   * - seed job
     - an accepted cross-correlation whose offset is below 0 or above G, the
       seed window's samples and its slot free
     - FFT job of the preamble kind with its window at p - G/8, p the
       refined position
   * - half seed job
     - an accepted cross-correlation whose offset lies in 0 to G after a
       preamble job out of range, or the seed job's completion out of range,
       then the seed window's samples and its slot free
     - FFT job of the preamble kind with ``half`` set and its window at
       p - G/8
   * - seed done
     - the FFT's completion of the seed job or the half seed job
     - the job's slot is freed
   * - signaling job
     - an accepted cross-correlation whose offset lies in 0 to G after a
       preamble job in range, or the seed done of a seed job in range or of
       the half seed job, then the signaling symbol's samples, its slot free
       and room in the pass queue
     - FFT job and pass queue entry for symbol 0
   * - header
     - the header decoder's result
     - on a good header, L and the constellation enter the context
   * - data jobs
     - a good header, then each symbol's samples, its slot free and room in
       the pass queue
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

A rejected integer search or cross-correlation counts a false alarm, and
so does a candidate rejected as early (see Counters and events). A failed
header sends nothing for the frame. Either way the sequencer spends
one clock in a reject state and takes the next detection from the second
clock after the result (the int_cfo or xcorr response, or the header
result). A candidate whose preamble, seed, half seed or signaling window
comes within 64 samples of being overwritten before its job is issued is
dropped the same way, without a false alarm or an event. The half seed
window is checked from its start at p - G/8, like the seed window, although
the FFT reads it only from p - G/8 + N/2. At N = N_MAX = 1024 the sample
buffer holds 4,096 pairs, so a seed or half seed job is dropped once the
write index reaches p - G/8 + 4,032. At a frame boundary such a job
therefore has 3,008 samples after the last sample of its window to wait
behind the previous frame's last symbols.

No window of an acquisition starts before the first buffered sample b, the
first pair taken since the hardware reset or the last clear (a datapath
reset and a skew flush clear the block). The sample buffer holds no sample
of the frame before b, and in simulation its words there are unknown. The
bound applies while fewer than D pairs (the buffer depth) have been taken
since, and sample indices are compared modulo 2^32 as signed numbers. A
detection whose position lies before b is taken with b as its coarse
position, so that the preamble window starts at b. The integer CFO search
does not depend on the timing, and the raised position still lies within E
of the middle of the preamble's cyclic prefix when that middle lies no more
than E before b. The cross-correlation request carries b and leaves out the
candidates before it (Preamble detector, Cross-correlation), so the refined
position p is never before b. A seed or half seed job whose window p - G/8
would start before b is not issued. The candidate is then rejected in the
job's wait, from its second clock, a false alarm is counted and
FALSE_ALARM is logged with detail 5. A window within 64 samples of being
overwritten is dropped first, as above. The signaling and data windows
start after p, so they never reach before b.

The preamble window starts at the coarse position, which can lie up to the
allowed coarse error E past the middle of the cyclic prefix (Preamble
detector, Cross-correlation). For an error above G/2 that window reaches
into the signaling symbol, and for one below -G/2 it starts before the cyclic
prefix. It still serves the integer CFO search, which does not depend on the
timing. The cross-correlation's offset, the refined position less the coarse
one (taken modulo 2^32 as a signed number), tells whether the window started
inside the cyclic prefix. When the offset lies in 0 to G, the pilot
estimator seeds from the first transform as it is. Otherwise the sequencer
issues the seed job, a second transform of the preamble at the refined
position with the total CFO removed, and the pilot estimator seeds from it
(Pilot estimator, Preamble seed). The seed job costs 2N FFT clocks and the
FFT latency before the signaling job, so it is issued only when it is
needed. The seed job and its descriptor carry
symbol 1 and shift 0 (the first preamble job symbol 0), which marks the seed
block for the pilot estimator, and it takes no pass queue entry. Its wait is decided like the other waits, from its second clock, on
its samples and its slot alone. The seed states count as acquisition for the
AGC freeze, and a clear returns them to searching like every other state. The signaling job waits for its completion, so the seed walk ends
before the signaling block leaves the FFT.

The transform that seeds the estimate (the seeding job) is the preamble job
when the offset lies in 0 to G and the seed job otherwise. A seeding job is
out of range when the block of some antenna is out of range
(``done.overrange`` not 0, see Spoilt acquisitions in the interface
document). The AGC's attack after a quiet spell can put its steps inside
the preamble, and the samples before the last step then spoil the whole
window. For such a seeding job the sequencer issues one half seed job: the
seed job's window at p - G/8, of which the FFT reads only the second half,
twice (FFT, Jobs and input). The preamble's useful part is two equal halves
of N/2, and its cyclic prefix continues that period, so those N samples
have the spectrum of the whole window, with 3 dB more noise, while they
start N/2 samples later, after an attack within the first half has
settled. The half seed job takes the place of the seeding job: it carries
symbol 1 and shift 0 as the seed job does, the pilot estimator seeds from
it with the seed window's timing, and its completion is the seed done whose
range flags the range rule reads. It waits for its samples and its slot
like the seed job, and is issued at most once per candidate, whatever its
own range.

The half seed job adds 2N FFT clocks and, because the signaling job waits
for its completion, 2N + L clocks (L the FFT latency) to the time from the
cross-correlation to the header result: 799 clocks at N = 256 and 3,103 at
N = 1024 with two antennas, against a symbol period of 2,176 and 8,704
clocks at guard 1/16. The signaling and data samples wait in the sample
buffer meanwhile, and the data jobs, which use 2N of every symbol period,
catch up within the frame. At a frame boundary the half seed job, like the
seed job, waits for its slot behind the previous frame's last symbols, so
it delays the header result further there. The previous frame's header is
already latched, so only the new frame's acquisition is later.

No data job is issued before the header result, so a failed header leaves
only the signaling symbol to finish its pass. The preamble and signaling jobs
and their descriptors carry constellation 0 and L = 0.

The NCO is set only when no FFT job is outstanding, so the previous frame's
symbols are all transformed with their own frequency and anchor.

Frame timeline
--------------

With p the refined position of the preamble's useful part (from the
cross-correlation), the useful part of symbol s (s = 0 for the signaling
symbol) starts at u(s) = p + (s + 1)(N + G). The FFT window of the signaling
and data symbols starts a back-off of G/8 samples earlier, at u(s) - G/8, so
that a small late timing error stays inside the guard. The preamble window
starts at the coarse position itself, which is the NCO anchor. The seed
window starts at u(-1) - G/8 = p - G/8, one symbol period before the
signaling window.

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

A move requested in clock R is pending from clock R + 1. A pending move is
decided in a clock in which the sequencer waits for a data job, the window
limits are current (from the wait's second clock, and not in the two clocks
after a move is applied), the frame's end by its count is not being computed
(the two clocks after the good header), the job is not cut, and the job is
not issued in that clock. The job is issued when it is due (see below) and
its slot is free with room in the pass queue, so a due job that waits for
its slot or for room takes the move. The move is applied in the clock after
it is decided, from the next data job on.

Slots are allocated in turn, in job order. Every FFT job takes the slot
after the one that the previous job took (slot 0 after slot 3), and the
first job after the hardware reset or a datapath reset takes slot 0. A job
whose slot is still held waits for it, even while another slot is free,
unless it is a data job taken early (see Early data jobs below). The
slot is chosen in the clock in which the wait decides to issue the job, and
it must count as free in that clock. A slot counts as free from the clock
after the one in which it is freed. The preamble slot is freed in the clock
of the integer search's response, the slot of a seed job or half seed job in the clock of its FFT completion, and a symbol's slot in the clock after
its final pass reports done (or, for a symbol at or past a cut, in the
clock in which the pass scheduler frees it). A slot whose final pass
reports done in clock f therefore counts as free from f + 2, and a job
decided in f or f + 1 waits if that slot is its turn, unless it is taken
early. The slot is marked held in the clock in which the FFT accepts the
job (for an early data job, in the clock of its claim), and its descriptor
is written in the same clock with the job's kind, symbol, pilot phase (s mod 4),
cumulative window shift and frame context. Its exponents, noise variances
and bad flag are written as 0, and the FFT's completion and the pilot
report fill them later.

Early data jobs
~~~~~~~~~~~~~~~

With time interpolation on, data symbol s + 1 runs only after the pilot
report of s + 4, which takes the slot of s. If the transform of s + 4 waited
for that slot, the passes of s, the transform and the report walk of s + 4
would run one after the other in every symbol period, which at N = 256 and
guard 1/16 takes longer than the period. A data job is therefore accepted by
the FFT before its slot is free, and only its output waits for the slot.

A data job other than the last one of its frame (s < L) is taken early when
it is due, is not cut, and all of these hold in the wait's deciding clock:

* the slot in turn is the slot of the pass queue's head,
* the head's first pass has been decided (the scheduler is in its issue, run
  or free state, from which every pass of the head runs and its slot is
  freed without another decision),
* no FFT job is outstanding and none is accepted in that clock.

An early job needs no room in the pass queue. Its acceptance moves the slot
in turn on and counts the job as outstanding, but the slot is not marked
held, the descriptor is not written and nothing is pushed into the pass
queue. The slot and the descriptor are kept as a claim, and the claim is
taken in the first clock in which the slot counts as free, that is in the
clock after the scheduler frees it: the slot is marked held, the descriptor
is written and the symbol is pushed, all in that clock. The queue then has
room, because the freed symbol left it in the clock of its free. A job
decided early whose slot is freed before the FFT accepts it is allocated at
its acceptance like any other job. At most one claim is pending, and no
other job is accepted while it is.

While the claim is pending, the top level withholds from the FFT the last
beat of the job's antenna-0 block (valid towards the FFT and ready towards
the frequency recovery are both held low for that beat). A stall inside a
block stops the FFT pipeline, and N - 1 beats are fewer than its latency, so
no output beat of the job appears and nothing is written into the slot while
the previous symbol's passes still read it. The withheld beat is taken at
the earliest in the clock after the claim, and the first output beat
follows after L - N + 1 more beats (32 at every N in the default build).
With the slot freed in clock f, the job's first output beat therefore comes
about f + 34, against f + 2 + 31 + L when the job waited for the slot.

Every early job is followed by a data job of its frame, so the timeline is
in a data wait while the job is held and while its antenna-1 block is read.
The sample buffer checks every read of a burst against the burst's first
sample, so an overrun of the held window is reported and cuts the frame at
the symbol of the last job issued, as for any data job. The last data job
of a frame waits for its slot as before, because the timeline ends with it.
A datapath reset's flush waits until the scheduler is idle, and ``clear``
returns the FFT, the burst path, the frequency recovery and the claim to
idle in the same clocks. The FFT takes no beat while ``clear`` is high.

The loop, measured with the output always ready (three iterations, two
antennas), is given in the table below in clocks.

.. list-table:: Loop from the passes of s to the first pass of s + 1
   :header-rows: 1

   * - part
     - N = 256
     - N = 512
     - N = 1024
   * - passes of s, pass 0 accepted to final pass done
     - 998 to 1,037
     - 1,766
     - 3,302
   * - final pass done to claim and withheld beat
     - 3
     - 3
     - 3
   * - withheld beat to first output beat
     - 32
     - 32
     - 32
   * - first output beat to FFT done
     - 518
     - 1,031
     - 2,055
   * - FFT done to pilot report
     - 498 to 522
     - 882 to 906
     - 1,650 to 1,674
   * - report of s + 4 to pass 0 of s + 1
     - 3
     - 3
     - 3
   * - loop
     - 2,076 to 2,115
     - 3,741
     - 7,069
   * - symbol period at guard 1/16
     - 2,176
     - 4,352
     - 8,704

When the jobs wait for the slot, as before this rule, the loop was 2,339 to
2,364 clocks at N = 256. With the rule the frames run sample-bound at every
size and guard, and the slot of s is normally freed before the job of s + 4
reaches its withheld beat.

Issue rule
~~~~~~~~~~

A job is issued once the second pair after its window's last sample (window
start + N + 1) has been presented, so a wait decides at the earliest in the
clock after the clock that presents it. If
the write index has come within 64 samples of overwriting the window's
first sample (at the buffer depth) when a data job is due, the frame is cut
at that symbol, or at the symbol before it when an FFT job is still
outstanding, because the older window of that job may not have been read
in full (an early job waits with its antenna-1 block unread). An overrun reported by the sample buffer during a data job
cuts the frame at the symbol of the last job issued.

Every cut is also given to the pilot estimator in the clock in which it is
decided, with the frame parity and the symbol at which the frame is cut
(``cut_valid``, ``cut_bank``, ``cut_sym``). The pilot estimator then keeps
the pilots of that symbol and of every later one of the frame out of time
interpolation (Pilot estimator, Bookkeeping), because such a window may
have been read after the sample buffer overwrote it. A cut is found while
the job of its symbol, if one was issued, is still outstanding, so the
cut always comes before that symbol's pilot report.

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
The cut is at that job's symbol, or at the symbol before it when an FFT job
is still outstanding, as in the issue rule. An early job held in that clock
may read its antenna-1 block after the sample buffer overwrote it, and once
the timeline has left its data symbols such an overrun cuts nothing, so its
symbol must already lie past the cut.
If the frame reaches its last data symbol first, it ends normally and the
candidate follows. An overrun in the meantime cuts the frame with
END_CUT_OVERRUN, and the candidate still follows.

Tracking enable
---------------

``track_enable`` is high while the timeline is in its data symbols: from the
clock after a good header result up to and including the clock in which the
FFT accepts the last data job (s = L), the clock in which a cut or holdover
ending is decided, or the first clock of a datapath reset's clear. Holdover
does not change it. The frequency recovery takes a pilot report into the
tracking loop when ``track_enable`` is high in the report's clock, so the
signaling symbol's report never enters the loop, and neither does the report
of a symbol that arrives after the last data job was accepted.

AGC freeze and step points
--------------------------

The AGC is frozen while a detection that is not stale waits in the queue,
from taking a candidate up to the signaling job, and while the header is
pending until the signaling symbol's last sample has arrived. Steps are
enabled freely while the timeline is idle and nothing waits. During data
symbols a step is enabled for the single sample pair at the start of each
guard interval, u(s) - G for s = 1 to L. The AGC's gain tags make such a
step invisible to the FFT.

``agc_step_enable`` is high in the clock in which the pair is presented. The
step points are counted from p and are not moved by the window moves. They
are armed in the clock of the good header result, starting at u(1) - G, and
in every later clock that presents a pair at or after the armed point, the
point moves on by N + G (after s = L nothing is armed). A point whose pair
came before the header is therefore passed over, so a step is enabled only at
the points u(s) - G whose pairs are presented after the clock of the header
result. Taking the next candidate disarms them. No step is enabled in a
frozen clock. While the header is pending the freeze holds up to and
including the clock that presents pair u(1) - G. The top level also holds the AGC while the
preamble detector reports a run in progress (its ``busy`` output), which
covers the time from a plateau's first sample to the detection's arrival in
the queue.

Pass scheduling
---------------

The signaling and data symbols enter a queue of four in job order, and are
processed from its head in that order, so their slots are freed in the
order in which they were allocated.
Whether the head symbol is ready is registered, so a symbol that reaches the
head is judged from its second clock there. The scheduler reads the sequencer's
own copy of the four slot descriptors, which takes the allocation write, the
FFT's exponents and the pilot report's noise variance and mark in the same
clocks as the symbol buffer's descriptors, so a pass
request is formed from registers of the sequencer. An assertion checks that
the copy equals the symbol buffer's in every clock.

* Every symbol waits for its FFT and for its pilot report, which writes the
  quality mark and the noise variance into its slot descriptor.
* The signaling symbol runs one final pass as soon as it is ready. The
  header decoder is started with the frame context in the clock after the
  pass is taken.
* Data symbol s runs once it is ready and, with TIME_INTERP other than 0
  (linear or the pilot estimator's own choice), once the pilot report of symbol min(s + 3, L) of its frame is in (with the
  last transformed symbol in place of L when the frame was cut), because the
  pilot estimator needs the marks of the symbols ahead. It runs
  ``iterations`` + 1 passes, the last one final. A symbol with a bad mark
  runs the final pass only.
* The pass count is ITERATIONS as it reads in the clock in which the
  symbol's first pass is decided, the clock before its request is first
  presented, and it holds for all of that symbol's passes, so a write
  applies from the next symbol to start. TIME_INTERP is
  read in every clock by the readiness rule above, so a write applies to
  the symbol at the head from the second clock after it.
* Every pass of data symbol 1 carries frame_start, and every pass of data
  symbol L carries frame_end unless a cut of its frame is known when the
  pass is presented. Only the final pass's flags reach the output. A symbol
  with a bad mark runs its single pass as pass 0, which carries the erase
  flag, so the symbol leaves as erasures.
* The last data symbol L of a frame that was not cut, with a good mark,
  also waits while the lock supervisor's tail wait is high (see Tail check
  below).
* Every data symbol s below the last one that will be transformed also
  waits for the pilot report of symbol s + 1, with time interpolation off
  as well. When that report has its mark bad, its SNR at or above
  LOCK_LEVEL.SNR_LOW, and a pilot slope that differs from the slope of
  symbol s's report by more than LOCK_LEVEL.PHASE_JUMP (16-bit wrapped
  difference), the window moved between the two symbols, and symbol s is
  erased as well: it runs as a symbol with a bad mark. The comparison is
  registered and sets the slot's flag in the second clock after the report,
  which the registered readiness covers. A slip that starts in the guard of
  s + 1 moves that window as a whole too, so it also erases s, although s
  holds none of the lost samples' effects. A report of a symbol at or past
  a known cut of its frame is not compared, so a window read after it was
  overwritten never erases the symbol before it. Its first pass is decided once the wait has fallen, and if the
  tail verdict is then set it runs as a symbol with a bad mark: one pass,
  pass 0, with the erase flag. The erasure and the pass count are taken in
  the clock in which the first pass is decided.
* The slot is freed when the final pass reports done. Symbols at or past a
  cut are freed without a pass once their FFT is done and their pilot
  report is in, so that no report arrives for a slot that holds another
  symbol.
* The descriptor sent with a pass of a cut frame carries the last
  transformed symbol in place of L, so the pilot estimator does not
  interpolate towards symbols that were never transformed.

The scheduler takes one step per clock. While it is idle, a due close (see
below) comes first. Otherwise, with the queue not empty and no flush
holding the passes, the head symbol's first pass is decided in a clock in
which the registered readiness is set and the head has not changed in the
previous clock (no pop, and no push into an empty queue). Each condition of
the readiness holds from the clock after its strobe, and the registered
readiness shows it one clock later. With d the clock of the FFT's
completion strobe for the head's slot, r the clock of its pilot report, a
the clock of the pilot report of symbol min(s + 3, L) when time
interpolation is on, h the clock of its frame's good header and j the clock
of a push into an empty queue, the first pass is therefore decided at the
earliest in clock max(d, r, a, h, j) + 2, and after a pop in clock p not
before p + 2 (f + 3 when the previous head's final pass reports done in
clock f). Its request is presented from the next clock until the pass
pipeline accepts it. After a
non-final pass reports done, the next pass is presented from the following
clock. After the final pass reports done, the slot is freed and the queue
pops in the following clock, so the next head can be decided two clocks
after the pop at the earliest. A head symbol at or past a cut is decided
for freeing, without the settling rule, in an idle clock from the clock
after the later of its FFT's completion and its pilot report, and is freed
and popped in the next clock. The
header decoder is started in the clock in which the signaling symbol's pass
is accepted.

A frame that was cut is closed once none of its symbols is left to run and
every data symbol already handed to the pass pipeline has reached the
output (the output unit reports the last data carrier, carrier K - 2, of
every symbol it takes). The sequencer then requests the closing beat with
the status of the cut, END_CUT_OVERRUN or END_LOST_LOCK, and starts no pass
until the output reports the close done. A cut of the next frame that
arrives during that wait is kept and closed in turn once the wait ends.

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

``clear_next`` is high in the clock before each clear clock. The input
pairing loads its ready from it. The sample buffer, the FFT, the symbol
buffer, the pass pipeline and the output unit register their own clear from
it, so that no ready or valid output of theirs depends on a port in the same
clock. The sequencer's ``clear`` drives the other units.

Counters and events
-------------------

.. list-table::
   :header-rows: 1

   * - counter
     - counts
   * - detections
     - detections taken from the queue, stale ones included
   * - false alarms
     - rejected integer searches and cross-correlations, candidates
       rejected as early or refused, and refused headers
   * - overruns
     - frames cut for lost samples
   * - frames cut
     - closing requests while a frame is open
   * - erased
     - final passes sent as erasures

The counter strobes are registered before they leave the sequencer. A
strobe in one of the two clear clocks of a datapath reset is not counted,
because it comes from a unit being cleared. The lock supervisor registers
the sequencer's event strobes, counts good and failed headers and losses of
lock, and logs the events (detect, header result, false alarm, frame end,
frame cut with its status, configuration error, skew, lock loss, relock).
Events that meet in one clock are queued and logged one per clock in a fixed
order.

Each strobe is high for one clock, the clock in which its cause is decided:

.. list-table::
   :header-rows: 1

   * - strobe
     - clock
   * - detection taken (DETECT counter)
     - a detection leaves the queue (``det_valid`` and ``det_ready``), stale
       or taken as a candidate
   * - candidate passed (DETECT event)
     - the judgment of a candidate that the cross-correlation accepted (its
       response, or the end of the wait for the last mark below) when it is
       neither rejected as early nor refused, with N + G and the early flag
       below
   * - false alarm
     - the integer search's or the cross-correlation's response with ``ok``
       clear, the judgment of a candidate rejected as early or refused, the
       rejection of a seed or half seed window before the first buffered
       sample, or a good header refused for a spoilt acquisition
   * - frame end (FRAME_END event)
     - the FFT accepts the job of data symbol L, whether or not the frame
       runs in holdover
   * - overrun cut (OVERRUN counter, FRAME_CUT event with detail 1)
     - the cut is decided while waiting for a data job, after an overrun
       report of the sample buffer or with the window within 64 samples of
       being overwritten
   * - holdover ending (FRAME_CUT event with detail 3)
     - the cut is decided while waiting for a data job whose window ends at
       or after the held detection's position
   * - close request (FRAME_CUT counter)
     - the pass scheduler asks the output to close a cut frame, or the first
       clock of a flush's closing step, counted when the output reports a
       frame open in that clock (a frame is open from the clock after its
       first beat is taken, and no close is requested in a clock in which a
       beat is taken)
   * - erased symbol (ERASED counter)
     - the pass pipeline accepts the final pass of a data symbol with a bad
       mark, or erased by the successor rule or the tail check
   * - configuration error (CFG_ERROR event)
     - an idle clock in which the FRAME register holds an invalid size or
       guard while ``cfg_error`` is low; ``cfg_error`` and
       STATUS.CFG_ERROR are high from the next clock

The end by count E of the last frame with a good header is recorded from
its header on and moves with the frame's window moves. The record is cleared
by the hardware reset, by a datapath reset and by the lock supervisor's
release at the end of a transmission, which also turns off the boundary rule
of the stale test until the next good header. The release reaches the
sequencer from a register of the supervisor, one clock after the clock in
which the transmission ends. The record also lapses once the write
index has reached E + D, with D the sample buffer's depth in pairs
(4 N_MAX, at least 2,048): a detection is too old once the write index is
D - N - 64 past its position, so after that no buffered detection can lie
before E, and every modular comparison with E stays within D of it. E + D is
registered from the timeline and is not used in the clock after a new E is
recorded.

The early flag is set when E is recorded and the refined position p of the
cross-correlation's response lies more than 16 samples before E (p + 16 < E,
with E - 16 registered from the timeline in every clock). A following
preamble's useful part starts at E + G or later, so the flag marks a
timeline that lost samples. A change of the first path within the guard
between two frames never sets it. The intrude flag is set when E is
recorded and p - G + 16 < W, with W = E - G_E/8 the end of the last data
symbol's FFT window (G_E/8 the back-off of the frame that recorded E, kept
with E) and G the guard of the candidate's own context: the candidate's
guard, less 16 samples of refinement error, begins inside that window. The
moved flag is set when E is recorded and p + 64 < E + G: the candidate lies
more than 64 samples, the allowance for a change of the first path between
frames, before where the last frame's timing puts it. Both limits are
registered from the timeline like E - 16. Every early candidate also
intrudes. With equal guards, a slip of d samples at the end of a frame sets
the intrude flag when d > 16 + G/8, the moved flag when d > 64, and the
early flag when d > G + 16.

While E is recorded and the last frame did not end in holdover, a candidate
with the early flag is taken only when the detector's halves check found
its preamble whole (``halves_whole``, Preamble detector, Halves check) and
its ``halves_level`` lies at most 4 (0.25 in log2) above that of the frame
that recorded E, kept with E from that frame's judgment (and known then).
A slip that takes the start of the useful part cuts every window of the
detection's run alike, so the run's own best does not show it, while the
last frame shows what a whole preamble gives on this channel (at N = 1024
a slip that ended 95 samples into the useful part gave 9 against 0, and
the frame was refined 42 samples late and delivered with bit errors when
it was taken). Otherwise it is rejected, whatever the latest quality mark of that frame:
it is not acquired, no DETECT event is raised, the lock state stays
searching, a false alarm is counted and FALSE_ALARM is logged with detail 1,
and the lock supervisor declares a loss of lock if lock is held
(FALSE_ALARM is logged before LOCK_LOSS). The lost samples may include part
of its own preamble, which would spoil the frame's first estimate with no
quality mark to show it.

While E is recorded (whether or not the last frame ended in holdover), a
candidate whose halves check is known and not whole, and which is not
rejected as early, is refused the same way, with detail 2 and no loss of
lock. A candidate whose check is not known is judged as if whole, except
that an early one is rejected. Otherwise the candidate is taken, and the
early, intrude and moved flags go with the candidate passed. The lock
supervisor declares a loss of lock for a candidate passed with the early or
the moved flag, if lock is held. An early candidate is judged only after
the last frame's timeline has ended, so no job of that frame is cut. Its
last data symbol is left to the tail check, which erases it for the intrude
flag or the loss of lock, and its other symbols to their marks.

When a candidate is judged and taken, its acquisition span is recorded:
from the first sample of the window that seeds the pilot estimator (the
coarse position c when the offset p - c lies in 0 to G, else the seed
window's start p - G/8) to the end of the signaling window,
p + 2(N + G) - G - G/8, with N and G of its own context. A half seed job
leaves the span as it is, because its samples lie inside it. A good header is refused when the lock
supervisor saw an input power drop over that span come back before the
header result (Lock supervisor, Input power). The sequencer then treats the header as failed: no data job, no
frame length for the pass scheduler, and one clock in the reject state. The
header is logged and counted as the decoder gives it (HDR_OK), and a false
alarm is counted and FALSE_ALARM logged with detail 3 after it.

The range rule leaves an antenna out of the frame when its block of the
transform that seeds the pilot estimator, or of the signaling transform, is
out of range (Spoilt acquisitions in the interface document). The sequencer
keeps two flags per antenna, ``seed_over`` and ``sig_over``. In the clock of
every FFT completion of the candidate's preamble job, seed job and half
seed job, ``seed_over`` takes ``done.overrange`` and ``sig_over`` is
cleared, so a later completion replaces an earlier one and ``seed_over``
holds the range of the job that seeds. In the clock of the
signaling job's completion, which comes before the header result,
``sig_over`` takes ``done.overrange``. An antenna is left out when either of
its flags is set. The flags are read in the clock of the header result, as
the spoilt flag is, and both resets clear them. A good header that is taken
enters the frame context with ``ant_off`` set for the antennas left out, so
every data job and slot descriptor of the frame carries them. When every
antenna of the build is left out, the header is refused the same way as
after an input power drop, with detail 4. A header refused by both rules is
logged with detail 3. The lock supervisor declares a loss of lock for this
refusal if lock is still held (LOCK_LOSS after FALSE_ALARM), as for a
refusal after an input power drop. An antenna left out of a frame that is
taken is no event for the supervisor, and no counter counts it.

The judgment waits for the last mark. When the last frame's timeline ended
with its last data job, the sequencer waits from that job's acceptance until
the pilot report of the job's slot has arrived, and the wait ends in the
second clock after the report, when the supervisor's latest mark shows it.
An early candidate whose response comes during the wait is held, with its
refined position, and judged in the first clock after the wait. A candidate
that is not early is judged at its response. The candidate passed or the
false alarm is strobed in the clock of the judgment.

Probe-visible strobes are listed in the Stage probes section of the
verification document.

Implementation
--------------

The sequencer (``lgn_sequencer``) decodes the acquisition and timeline state,
hands frames to the pass scheduler, raises the supervisor events and counter
strobes, and instantiates the pass scheduler and the following parts:

.. list-table::
   :header-rows: 1

   * - module
     - contains
   * - ``lgn_seq_pkg``
     - state names of the acquisition and timeline state machine
   * - ``lgn_seq_config``
     - configuration check, size and guard in use, next frame's context and
       lengths
   * - ``lgn_seq_window``
     - newest sample, window limits of the next job, sample arrival and loss
       tests, holdover ending test, window moves
   * - ``lgn_seq_boundary``
     - end by count, stale test, early flag, wait for the last mark, the
       judgment of a candidate with its halves check, and the acquisition
       span
   * - ``lgn_seq_slots``
     - slot allocation and outstanding FFT jobs
   * - ``lgn_seq_jobs``
     - FFT job and slot descriptor
   * - ``lgn_seq_agc``
     - AGC freeze and step points
   * - ``lgn_seq_flush``
     - datapath reset and flush steps
   * - ``lgn_seq_timeline``
     - acquisition and timeline state machine, frame context, candidate,
       frame lengths, symbol count and window start, holdover ending

Lock supervisor
---------------

The lock supervisor's states, the causes of loss of lock and the rules of
holdover are specified in the interface document (Loss of lock and
holdover). The sequencer reads only whether the supervisor is in holdover,
for the stale rule and the holdover ending, whether the latest quality mark
of the frame is bad, the release at the end of a transmission, and the tail
wait and verdict for the pass scheduler. This section gives the
supervisor's clock-level behaviour.

Inputs
~~~~~~

Every strobe that the supervisor receives is registered once: the
sequencer's strobes above, the header decoder's result, the pilot reports
of data symbols (the bad and jump flags and the symbol index, the reports of
signaling symbols are ignored), and the skew error. The sequencer registers
its frame start, frame end, false alarm and candidate judgment strobes
(early, intrude, moved, slipped, refused) at its own outputs, and the
supervisor registers the others at its inputs. It decides in the clock
after the strobe, here called the decision clock. A new lock state, a loss
of lock or a relock therefore shows in the second clock after the strobe,
which is the clock that the lock stage stream writes. The strobes of the
sequencer, the header decoder and the pilot reports in the two clear clocks
of a datapath reset are discarded, because they come from units being
cleared. Skew errors and the configuration error are taken in every
clock.

In the decision clock the state moves as follows, with a datapath reset's
first clear clock moving every state to searching:

.. list-table::
   :header-rows: 1

   * - state
     - decision
     - next state
   * - searching
     - candidate passed
     - header
   * - searching
     - candidate rejected as early (loss of lock if lock is held)
     - searching
   * - header
     - failed header
     - searching
   * - header
     - good header, with an input power loss declared since the candidate
       passed or in this clock
     - holdover
   * - header
     - good header otherwise
     - locked
   * - header
     - overrun cut or holdover ending, without a header result
     - searching
   * - header
     - candidate rejected for a seed window before the first buffered sample
     - searching
   * - locked, holdover
     - frame end, overrun cut or holdover ending
     - searching
   * - locked, holdover
     - candidate passed, with none of the above
     - header
   * - locked
     - loss of lock, with none of the above
     - holdover
   * - holdover
     - relock, with none of the above
     - locked

Lock is held from the clock after the decision clock of a good header that
enters the locked state, or of a relock, up to and including the clock in
which a loss of lock is declared, the transmission ends or a datapath reset
clears. A loss of lock is declared only while lock is held, so it is declared
once. An input power loss while lock is not held (before the first locked
frame, for example) has no effect, and the good header that follows enters
the locked state.

Quality mark runs
~~~~~~~~~~~~~~~~~

Two counts, the bad run and the good run (each saturating at 15), are set to
0 in the decision clock of a header result (good or failed), which counts no
report of that clock, and by a datapath reset. Otherwise, in the decision
clock of a data symbol's report:

* A bad mark increments the bad run and sets the good run to 0.
* A good mark sets the bad run to 0 and increments the good run if the mark
  counts for recovery.

In the decision clock of a loss of lock the good run is set to 0 and
neither run counts the report of that clock. A report declares loss of lock
when its jump flag is set, or when its mark is bad and the bad run plus one
reaches BAD_RUN (0 counts as 1). Runs are counted in the order of the
reports, across the end of a timeline, until the next header result.

A mark counts for recovery when its symbol index is at least the recovery
start. The recovery start is set to 0 by every header result and by a
datapath reset, and a loss of lock from an input power drop sets it to the
symbol of the sequencer's next data job (L once the last data job has been
issued). In holdover, a report whose mark is good and counts, with the good
run plus one reaching RECOVER_RUN (0 counts as 1), relocks, unless a frame
end, overrun cut, holdover ending or candidate passed is decided in the same
clock.

The latest mark given to the sequencer is cleared by every header result
and datapath reset and set to the mark of each data symbol's report, from
the clock after its decision clock.

Input power
~~~~~~~~~~~

Each antenna is below the floor from the clock after an AGC ``level_valid``
strobe with ``level`` greater than FLOOR, until the clock after a strobe with
``level`` at most FLOOR. It is paused likewise with the pause level, FLOOR -
36 for a FLOOR above 36 and 0 otherwise, in place of FLOOR. After the
hardware reset and every datapath reset no antenna is below the floor or
paused until its first level strobe, and a level holds through the settle
time and other samples for which the AGC gives no level.

The drop run counts the pairs presented while every antenna is below the
floor, and is set to 0 in every clock in which one is not. It saturates at
4095. The drop holds in every clock in which every antenna is below the floor
and the run is at least RUN, so it begins in the clock after the RUN-th pair
of the run is presented (RUN = 0 turns the drop off). The run's first pair
is the pair presented in the clock in which the run leaves 0. The drop's
start is the first pair of the fall of the signal (below) that holds in
that clock, or else the first pair of the first fall that begins in a later
clock while every antenna stays below the floor, up to and including the
clock in which the drop begins, or else the run's first pair. Its hit index
is the RUN-th pair. The pause and
its run are formed in the same way from the paused antennas, except that a
RUN of 0 makes every clock in which all antennas are paused a pause. Because
the pause level lies below the floor, a drop is always a pause.

The frame's end is known from the second clock after the decision clock of
a good header that the sequencer takes (the clock from which its end by
count E reads the frame's value) up to and including the decision clock of
the next candidate passed. A datapath reset makes it unknown. The first end is
the end by count of a frame with one data symbol, p + 2(N + G) + N, which is
the end of the candidate's acquisition span plus N + G + G/8. It is
registered in every clock, so it holds the candidate's value from the
clock after the decision clock of the candidate passed.

An input power loss is decided in a clock in which one of these holds:

* The drop begins in this clock, the state is header and the drop's start
  lies before the first end.
* The drop begins in this clock, the state is locked or searching, the
  frame's end is known and the drop's start lies before it.
* The frame's end is known, the state is locked and a late drop is kept
  whose start lies before that end.
* A candidate passed is decided in this clock, and the drop held in the
  previous clock, or the kept drop has not lapsed and either started at or
  after the start of the candidate's acquisition span or has its latest
  pair at or after the span's start + 64 (see below).

A drop that begins in the header state with its start at or after the
first end, or in the locked state while the frame's end is not known, is
kept as the late drop with its start, unless one is kept already. The late
drop is dropped in every clock in which the state is searching or the
frame's end is known, in the decision clock of a candidate passed and by a
datapath reset. It is therefore judged in the first clock in which the end
is known, once, against the end that the good header gave.

With lock held an input power loss is declared as a loss of lock. In the
header state, and at a candidate passed, it also makes the frame's good
header enter holdover. A drop that begins in holdover, while searching with
the frame's end not known, in the locked or searching state at or after the
frame's end by its count, or as a late drop that starts at or after that
end, is declared only at the next candidate passed as above. Between frames
it also counts as a pause for the watch below. A drop that started at or
after the frame's end and ended before the next preamble, whose run the
level's lag can complete after that candidate's coarse position, is such a
pause. The end stays known while searching, so a drop that starts inside
the frame and whose run completes after the timeline ends is still
declared.

The supervisor also keeps the run's first pair and the latest
pair of the latest drop, in every state, from the clock after its drop
clocks. The kept drop has lapsed from the clock after a clock in which no
drop holds and the newest pair presented lies at or after its latest pair
+ D, with D the sample buffer's depth in pairs (see the record of E under
Counters and events), up to and including the next clock in which a drop
holds. No candidate's
span can start D or more before the newest pair, so a lapsed drop never
reaches one, and every modular comparison with the kept pairs stays within
D of them. A drop counts for a candidate's acquisition span when it has not
lapsed, starts before the span's end and either starts at or after the
span's start or
has its latest pair (the pair of the current clock for a drop that holds)
at or after the span's start + 64. A drop that started before the span
counts only from 64 samples into it, because the level of an attack window
reads the silence before the signal for up to a window and a settle time
after the signal returns (33 samples into the guard after the lead-in of a
top-level run).

Every antenna keeps its latest level, from the clock after its strobe, and
its weakest level (the largest value) of the latest drop. A pair counter
counts the pairs presented modulo 256 from either reset, and a block
begins in every clock that presents a pair while the counter is 255. In a
clock c the weakest level is the largest of the antenna's latest levels
over the clocks from the later of two up to c - 1: the clock that presents
the drop's start, and the start of the block before the latest block that
began before c. It is 0 after either
reset until the first drop begins, and in the clock in which a drop begins
it is already that of the new drop. An antenna has risen in a clock when
its latest level plus 40 (10 dB) is at most its weakest level. A level from
before the drop's start never counts, so a quieter gap before a step down
cannot make the stepped level a return. A level older than the previous
block never counts either, so the AGC's rise after a step down, at most
2 dB over two blocks at the reset settings, cannot make a return. The back
flag is cleared in the clock in which a drop begins. In a clock in which
every antenna has risen and one had not in the clock before, it is set and
the latest pair is kept as the return's pair, so the flag tells that the
latest drop came back and the pair where it last began to. The gain is held from the detector's run to the header result
(see AGC freeze and step points), so until then the level moves only with
the input.

A return counts for a candidate's span when the back flag is set and the
return's pair lies at or after the span's start. A step's drop can last
beyond its own frame, and a dropout inside it would otherwise spoil the
next frame too. In the clock after a candidate passed, the spoilt flag is
set when the kept drop and the return both count, and cleared otherwise.
While the state is header it is also set in every clock in which both
count. The flag stays
set until the next candidate passed, so a later drop cannot clear it, and
the sequencer and the supervisor both read it in the clock of the header
result. Only the latest drop is compared, and a drop whose run completes
after the header result is not seen. A write of FLOOR or RUN can begin or
end a drop but makes no rise, so it cannot spoil an acquisition by itself.

A good header of a spoilt acquisition is refused: the state returns to
searching, lock is not taken, and FALSE_ALARM is logged with detail 3 after
HDR_OK. A drop over the span has declared a loss of lock, while lock was
held, when its run completed before the decision clock of the candidate
passed or in the header state. Otherwise, if lock is
still held, the refusal declares it (LOCK_LOSS after FALSE_ALARM). FLOOR and
RUN are read in every clock, so a write applies from the next clock. Both
resets clear the flags, the levels and the kept drop.

Each antenna is dipped likewise with the dip level, FLOOR - 44 for a FLOOR
above 44 and 0 otherwise, in place of FLOOR. Unlike the drop and the pause,
a dip needs one antenna only: the dip run counts the pairs presented while
some antenna is dipped, saturates at 4095 and is set to 0 in every clock in
which none is, and a dip holds in every clock in which some antenna is
dipped and the dip run is at least RUN (with a RUN of 0, in every clock in
which some antenna is dipped). At the reset values of FLOOR and of the
AGC's TARGET the dip level lies 3 dB below the target and 2 dB above the
pause level, so a gap between frames that is a pause on the antennas that
carry the signal is also a dip, and it stays a dip while another antenna
lies in a deep null, where its AGC holds the level of its own noise. A pause
is always a dip. A fade of one antenna can be a dip too, which is why a dip
only keeps the tail verdict clear and never chooses a count.

An input stop is a run of 512 clocks or more in which no pair is presented
(64 pair periods at the top rate), which a slip makes, because the lost
samples take their time at the input. The stop record holds the first pair
presented after the latest stop, from the clock after that pair, and is
cleared by the hardware reset and every datapath reset. A stop counts for a
frame when the record lies at or after E - (N + G), with E the frame's end
by its count: the stop ended in the last data symbol's period or later. A
source that stops its stream for 512 clocks or more without losing samples
is taken as one that slipped.

The tail stop flag is set in a clock that presents the first pair after a
stop, when that pair lies within E - (N + G) to W - 1, with W = E - G/8 the
end of the last data symbol's FFT window and G taken from N + G as N + G
less its highest power of two. The last window then holds samples from
after the stop. The flag is cleared like the tail zero flag below.

Every antenna keeps a running level R of 10 bits, in sixteenths of a
decibel below full scale. Its first level strobe after the hardware reset
or a datapath reset sets R to 4 ``level`` and clears the antenna's fallen
flag. Every later strobe sets the fallen flag when 4 ``level`` > R + 80 and
clears it otherwise, and sets R to R + floor((4 ``level`` - R) / 4). Both
resets clear the fallen flags, and the flags hold from the clock after the
strobe, as the floor comparison does. A fall of the signal begins in a
clock in which every antenna is fallen while in the previous clock some
antenna was not, and its first pair is the newest pair presented in that
clock. It lasts while every antenna stays fallen.

Each antenna is silent from the clock after an AGC ``level_valid`` strobe
with ``peak`` greater than FLOOR and 4 ``peak`` greater than R + 224, with R
as it stood before that strobe (4 ``level`` of the same strobe for the
first one after a reset), until the clock after a strobe for which either
comparison fails. It is silent while every sample of its latest level
window lies below the floor and more than 14 dB below the running level,
so the own samples of a weak signal a few dB above the floor do not pass
for silence. After the hardware reset and every datapath reset no antenna
is silent until its first level strobe.

A fall is a clock in which every antenna is below the floor while in the
previous clock some antenna was not. The fall record is set, and the tail
zero flag with it, in a clock in which a fall of the signal lasts, every
antenna is below the floor, the frame's end is known and the fall of the
signal's first pair lies within E - (N + G) to E - 1. The record is cleared
in the decision clock of every candidate passed, which comes first when
both fall in one clock, and by a datapath reset. A fall loss is decided in every clock in which the record
is set and the watch runs (see Missed frames and pauses), and with lock
held it is declared as a loss of lock, which stops the watch and erases
the last data symbol by the tail zero flag. A dropout into noise over the
frame's end is seen this way even when its noise lies too close to the
floor for a drop, or when its level falls below the floor only after E. A
level window of a weak signal that dips just below the floor leaves the
record clear, because it lies within 5 dB of the running level.

The supervisor also keeps whether the newest pair presented in the latest
fall lay within E - (N + G) to E + 14, judged in the clock of that fall
with the E of that clock, and both resets clear it. The tail zero flag is
also set in a clock in which every antenna is silent
and the newest pair presented lies within E - (N + G) to E + 14, when the
latest fall, which may be this clock, lay within that range. Because a
silent antenna is also below the floor, every antenna has stayed below the
floor since that fall.
Every antenna is silent from the eleventh clock after the last sample of a
window whose samples all lie below the floor, when the newest pair is that
sample or, at the top rate, the next one. A flag set with the newest pair
before E + 15 therefore shows a level window of zeros or noise (16 samples
at the AGC's reset configuration) that began before E, in the last data
symbol's period, after a fall in that period. A window that straddles the
end of a transmission can have a mean below the floor, but it leaves the
flag clear while one of its signal samples lies above it. A signal that
was already below the floor before the period, such as one stepped down
inside its preamble, leaves it clear although the peaks of its windows
move about the floor. The flag is cleared in the decision clock of every
header result, which comes first when both fall in one clock unless the
conditions of the fall record hold in that clock, and by a datapath reset.

A drop is long while its run reaches N + G. When a drop ends (the first
clock without it after a clock with it) and it was not long, the quiet limit
is set to the latest pair presented plus 3 (N + G) / 2, and it holds until
the next such drop or datapath reset. While the timeline runs in holdover a
detection before the quiet limit is stale. N + G here and below is that of the last candidate
the sequencer has taken.

Missed frames and pauses
~~~~~~~~~~~~~~~~~~~~~~~~

The watch starts in the decision clock of a frame end whose state is locked,
and stops with a candidate passed, a loss of lock, the end of a transmission
or a datapath reset. While it runs, two counts are kept, both 0 while it
does not run:

* The gap count adds one for every pair presented from the clock after the
  decision clock on. It is set to 0 in every clock with a pause, so after a
  pause it counts the pairs presented from the first clock without one.
* The quiet count adds one for every pair presented in a clock with a pause,
  across every pause of the watch.

Here a clock in which the watch runs is one from the clock after the
decision clock in which it starts up to and including the decision clock in
which it stops. Two flags are kept as well, both cleared while the watch
does not run:

* The dip flag is set from the clock after a clock in which the watch runs
  and a dip holds.
* The pause flag is set from the clock after a clock in which the watch
  runs and a pause holds.
* The candidate flag is set from the clock after a clock in which the watch
  runs and the registered take strobe is high, and cleared from the clock
  after a clock with the registered false alarm strobe and no registered
  take strobe. It shows a candidate in flight.

A missed frame is decided in a clock in which there is no pause, the
transmission does not end (see below, so the release comes first when both
fall in one clock) and one of these holds:

* The gap count is at least 7P / 2 and the pause flag is clear.
* The gap count is at least 3P and the pause flag is set.
* The gap count is at least 5P / 2, a stop counts for the last
  frame, the candidate flag is clear and there is no registered take
  strobe in this clock.

P is the watch period, N + G of the size and guard in use for searching
(Configuration in use), which the next acquisition will use. It equals N + G
of the last candidate the sequencer has taken until a FRAME write made
during the frame is registered as the size in use, in the first idle clock
after the timeline ends. From the next clock P is that of the new size,
whose candidate passes about two of its own periods after its first sample
because the detector restarts at the new size.

It is therefore decided in the clock after the pair that completes a count,
or, once the shorter count is complete, in
the second clock after a false alarm strobe that clears the candidate flag.
The shorter count applies once the input has stopped and no candidate is
being judged. A slip that hides the next preamble stops the input, while a
gap between frames does not, and a following preamble is taken about
1.4 (N + G) after its first sample. A 200-sample slip from 60 samples
before the end at N = 256 and guard 1/16 is then declared 60 + 200 + 680
samples, or 3.46 periods, after it began, where the longer count alone
gives 4.46. A bad mark whose decision clock falls while the watch runs is a
loss of lock at once. The transmission ends, and lock is released without an
event, in the clock in which the quiet count reaches N + G of the last
candidate taken. Every other limit of the watch, and the hold's bound
below, uses P of the clock in which it is compared. A take changes the last
candidate's N + G from the clock after the sequencer's take strobe, which
is the supervisor's decision clock of the take, and the size in use changes
in the clock after an idle clock that registers a new valid size or guard.

Tail check
~~~~~~~~~~

A slip near the end of a frame can leave the last data symbol's mark good
although its FFT window holds samples of the next frame, which the next
preamble's position shows. The tail wait is high while the missed-frame
watch runs, lock is held and the hold's own bound has not been reached. The
bound is reached, and stays reached until the next watch starts, when the
pair presented lies 9P / 2 or more after the pair presented when the
watch started, or after 8P clocks in which no pair has been presented
(the input has stopped). No
pause restarts it. The tail verdict is cleared in the
decision clock of every frame end and set in the decision clock in which the
watch stops, while lock is held, with evidence of lost samples, either while
the dip flag is clear or a stop counts for the last frame:

* a candidate passed with the intrude flag;
* a loss of lock from a slipped or moved candidate;
* a loss of lock from a missed frame, when no candidate was taken during
  the watch (the sequencer's take strobe, registered), or when one that was
  taken had its coarse position before E (sent with the take strobe).

It stays clear when the watch stops otherwise: a candidate passed without
the flag, the end of the transmission, or a loss of lock from an input power
drop, a bad mark, or a missed frame whose candidates all lay at or after E.
It also stays clear after a dip in the watch with no stop that counts,
whatever the evidence. Only a slip loses samples, and a slip stops the
input. A signal dropout over the next preamble is a dip, and it can leave no
candidate or one refined early from the part of the preamble that remains,
but it cannot put samples of the next frame into the last symbol's window.
A complete last symbol with a good mark before it therefore leaves as data.
The last symbol then leaves as its own mark says.

The verdict is also set in the decision clock in which the watch stops,
while lock is held, when the tail zero flag or the tail stop flag is set,
whatever the dip flag and the candidates. Zeros over the end of the last
window, or a slip that ends inside it, then erase the symbol, which a few
such samples leave with a good mark. A slip into a long guard can leave the
next preamble whole enough to be taken and rejected, which the missed-frame
evidence does not count. The other limits of the check are computed from E
and from N + G of the context in use, which is the last frame's until the
next candidate is taken, so a register write made during the hold applies
to them from the next acquisition. A datapath reset's clear
drops the watch, the bound, the verdict and the taken flag, and the flush
empties the pass queue, so it releases nothing. The wait and the verdict change
in the same clock, so the pass scheduler sees the verdict with the wait's
fall. A frame cut by an overrun or ended by a detection in holdover has no
frame end, and a frame whose end is decided in holdover starts no watch, so
neither waits.

Events and counters
~~~~~~~~~~~~~~~~~~~

The supervisor raises each event in its decision clock: the clock after the
strobe of the sequencer, the header decoder or the input pairing, or, for
LOCK_LOSS and RELOCK, the clock in which the loss or relock is decided. A
loss from an input power drop is decided in the clock after the RUN-th pair of
the drop (for a late drop, in the first clock in which the frame's end is
known), and a missed frame in the clock after the pair that completes the
gap count. Raised events wait in one
pending flag per source (the header result, false alarm, frame end, frame
cut, configuration error, skew, detect, lock loss and relock, in that order),
and in every clock the first pending source in that order is handed to the
register block, which logs it in the next clock. The order therefore holds
among every event still waiting, not only among those raised together. An
event raised while one of the same source still waits is merged into it, and
the waiting one's detail is logged. A datapath reset drops no event. The
events still pending and those raised in its two clear clocks are logged in
the same order.

The counts of good and failed headers and of losses of lock are strobed in
the clock after the decision clock.
