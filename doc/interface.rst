Interface
=========

Lagoon-COFDM takes one stream of complex samples per antenna from the
digital down-converter, sets the gain of each antenna's analog gain stage,
and delivers one beat of soft bits per data carrier to the FEC decoder. An
APB4 port holds the configuration, status, counters, event log and
interrupt. Everything runs on one clock, ``clk``, nominally 80 MHz, and the
block is built for one antenna count, maximum FFT size and input width (the
build parameters ``num_ant``, ``n_max`` and ``in_w``).

Ports
-----

NA is the antenna count of the build (1 or 2).

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - port
     - dir
     - width
     - timing and use
   * - ``clk``
     - in
     - 1
     - clock of the whole block, APB included
   * - ``rst_n``
     - in
     - 1
     - hardware reset, active low, asserted asynchronously and released
       through a three-flop synchronizer
   * - ``s_axis_tvalid``
     - in
     - NA
     - input stream valid, one bit per antenna
   * - ``s_axis_tready``
     - out
     - NA
     - input stream ready from a flip-flop, low in reset and in the two
       clocks of a datapath reset's clear, high from the first clock after
       either ends
   * - ``s_axis_tdata``
     - in
     - NA x 32
     - one sample per antenna and transfer, I in the low lane and Q in the
       high lane
   * - ``gain_code``
     - out
     - NA x 6
     - gain of each antenna's gain stage in dB (0 to 63)
   * - ``gain_update``
     - out
     - NA
     - one-clock strobe in the clock a new ``gain_code`` is first shown, both from flip-flops one clock after the AGC's decision
   * - ``m_axis_tvalid``
     - out
     - 1
     - output stream valid
   * - ``m_axis_tready``
     - in
     - 1
     - output stream ready (backpressure)
   * - ``m_axis_tdata``
     - out
     - 48
     - six 8-bit LLR lanes
   * - ``m_axis_tuser``
     - out
     - 32
     - symbol and carrier index, CSI, constellation and flags
   * - ``m_axis_tlast``
     - out
     - 1
     - last beat of a frame
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB4 byte address, bits 1:0 ignored
   * - ``pwdata``, ``prdata``
     - in, out
     - 32 each
     - APB4 write and read data
   * - ``pstrb``
     - in
     - 4
     - APB4 write byte strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection attributes, ignored
   * - ``pready``, ``pslverr``
     - out
     - 1 each
     - APB4 ready (one wait state) and error
   * - ``irq``
     - out
     - 1
     - interrupt, active high, level

Every input is sampled on the rising edge of ``clk`` and every output changes
only after a rising edge, except that ``rst_n`` acts at once. With one
antenna the ports are one antenna wide.

Input streams
-------------

Each antenna has an AXI4-Stream slave without ``tlast``. A transfer takes
place in a clock where ``s_axis_tvalid`` and ``s_axis_tready`` of that antenna
are both high. The sample is taken from the low IN_W bits of each 16-bit lane
of ``s_axis_tdata``, as two's complement, and the upper bits of each lane are
ignored.

.. list-table:: Input sample
   :header-rows: 1

   * - bits
     - content
   * - IN_W - 1 to 0
     - I
   * - 15 to IN_W
     - ignored
   * - 16 + IN_W - 1 to 16
     - Q
   * - 31 to 16 + IN_W
     - ignored

``s_axis_tready`` is high whenever the block is out of reset and no datapath
reset is clearing it, so the input is never stalled in normal operation. The
source must send at most one sample per antenna every eight clocks, which is
10 Msps at 80 MHz, and every rate below works unchanged. While
``s_axis_tready`` is low the source may hold or drop its sample, because the
block counts only the samples it has accepted.

With two antennas, samples are paired by their count. The n-th sample
accepted on antenna 0 and the n-th on antenna 1 form sample pair n, which is
the sample index used throughout the block. Pair indices count from 0 at the
hardware reset and wrap at 2^32. A skew between the streams of up to 8
samples is absorbed. The skew is the difference between the numbers of
samples accepted on the two streams at any clock, and a source that places
its samples anywhere in their slots can make it one more than its offset in
slots. Whether a skew is absorbed is decided by the skew queues below: a
stream whose sample finds its queue holding 9 samples ahead of the pairs
formed causes a skew error (counter SKEW, event SKEW), and the block
flushes as for a datapath reset. Pairing then resumes at the count of the
stream that is ahead, and the samples of the other stream are discarded
until its count reaches the same index, so the two antennas stay aligned
across every flush and datapath reset.

Inside the block, a pair is presented in the second clock after the
transfer that completes it (one clock in the skew queue and one in the pair
register), with its index, but never less than eight clocks after the
previous pair. A source that keeps the rate but places its samples anywhere
within their eight-clock slots is therefore evened out, and its jitter waits
in the skew queues. The skew queue of each antenna holds 9
samples, which leaves room for the sample of a stream 8 samples ahead that
arrives in the same clock as the partner of its oldest queued sample. A pair
leaves the queues before the samples transferred in the same clock enter
them. A skew error is reported in the clock after a sample that finds its
queue holding 9 samples, and that sample is lost with the queues' contents.
Pairing restarts at the index after the lost sample. A datapath reset
empties both queues and restarts pairing at the count of the stream that is
ahead.

Gain port
---------

``gain_code`` is the gain in dB that the gain stage of each antenna must
apply, and ``gain_update`` pulses for one clock in the clock in which a new
code first appears. The code holds until the next strobe. Both are 0 after
the hardware reset. The first update, after the hardware reset and after
every datapath reset, loads the AGC's ``init_gain`` configuration field. The
gain stage is expected to apply a new code after the number of samples given
by the AGC's ``delay`` field, and the block tags every stored sample with the
code that was in effect when it was taken. Updates never occur while the
receiver holds the gain frozen around a preamble and the signaling symbol.

Output stream
-------------

The output is an AXI4-Stream master with one beat per data carrier. A beat
is transferred in a clock where ``m_axis_tvalid`` and ``m_axis_tready`` are
both high. Once ``m_axis_tvalid`` is high it stays high, with every payload
bit unchanged, until the beat is transferred. This holds across a datapath
reset. Only the hardware reset withdraws ``m_axis_tvalid``.

.. list-table:: Output data
   :header-rows: 1

   * - bits
     - content
   * - 8 i + 7 to 8 i
     - LLR of bit b_i of the carrier (i = 0 to 5), 6-bit two's complement
       in [-31, 31] sign-extended to 8 bits, positive when the bit is more
       likely 0

Lanes 0 and 1 are used for QPSK, 0 to 3 for 16QAM and 0 to 5 for 64QAM. The
bit order b_0 to b_5 is the waveform's Gray map order. Lanes beyond the
constellation's bits are 0.

.. list-table:: Output user bits
   :header-rows: 1

   * - bits
     - field
     - content
   * - 7 to 0
     - symbol
     - data symbol index s, 1 to L
   * - 17 to 8
     - carrier
     - logical carrier index c, 0 to K - 1
   * - 25 to 18
     - CSI
     - combined channel state information, 0 for an unreliable or erased
       carrier
   * - 27 to 26
     - constellation
     - 0 QPSK, 1 16QAM, 2 64QAM
   * - 28
     - frame start
     - first beat of a frame
   * - 29
     - erasure
     - the LLRs carry no information and are 0
   * - 31 to 30
     - end status
     - on the ``m_axis_tlast`` beat: 0 normal end, 1 cut for lost samples
       (overrun), 2 cut by a datapath reset or skew flush, 3 ended in
       holdover by a detection (lost lock). 0 on every other beat

Output order
~~~~~~~~~~~~

For every frame whose header is good the output carries data symbols 1 to L
in order, each with its data carriers in increasing c, each exactly once. The
first beat has the frame start flag and the last has ``m_axis_tlast`` with
end status 0. A frame whose header fails sends no beat.

A data symbol whose quality mark is bad, or which the slip rules of Loss of
lock and holdover erase, is sent in its place as erasures. Every beat of
the symbol has the erasure flag set, LLRs 0 and CSI 0, and no other beat of
the frame is erased. The mark is the symbol's own (see Loss of
lock and holdover below), so whether a symbol is erased does not depend on
the lock state at the time it is processed, and the good symbols around a
short fade are sent normally.

Missing samples inside a data symbol's window set its mark bad when every
antenna that carries signal shows them: a run of four or more zeros, or a
dropout into noise more than 18 dB down over eight samples or more (FFT,
Gap check, and Pilot estimator, Quality mark). The symbol is then erased,
and its pilots are kept out of its neighbours' time interpolation. Such a
run in the signaling symbol's window erases data symbols 1 to 3, whose bad
marks count towards BAD_RUN as any others do. A run on
one antenna while another carries signal erases nothing, and that antenna
is given the largest noise variance in the symbol's combining instead. The
symbol's pilots are then kept out of every estimate as well, its own and
its neighbours'.

The gap check judges a run against the power of the samples beside it, and
stops where that power is low. A run of four to seven zeros is flagged
while the antenna's input lies no more than 21 dB below the AGC target, and
a run of eight or more while it lies no more than 36 dB below. Below these
levels the runs are not flagged, which a LOCK_POWER.FLOOR set more than
21 dB below the target allows while lock is held.

A frame can also end early. It then ends with one closing beat, which is the
next data carrier in sequence after the last beat of the frame: the next
carrier of the same symbol that is not a pilot, or carrier 1 of the next
symbol when the symbol's last data carrier has been sent. The closing beat
has ``m_axis_tlast``, the end status, the erasure flag, LLRs 0, CSI 0 and the
constellation of the frame, and it is not a frame start. What precedes it
depends on the ending:

.. list-table:: Early endings
   :header-rows: 1

   * - ending
     - end status
     - beats before the closing beat
   * - samples of a data symbol lost (overrun)
     - 1
     - data symbols 1 to j whole, so the closing beat is carrier 1 of
       symbol j + 1
   * - datapath reset or skew flush
     - 2
     - an in-order prefix of the frame that may end at any data carrier
   * - detection in holdover
     - 3
     - data symbols 1 to j whole, so the closing beat is carrier 1 of
       symbol j + 1

A frame that ends early before any of its beats has been sent sends nothing.
Erased symbols count as sent symbols in all of these cases. The top level
checks these rules with concurrent assertions on the output port in every
simulation.

Backpressure is absorbed as long as the stall stays within the
specification's figure: a single stall of one symbol period (8 (N + G)
clocks at the top input rate) at any point, including across a frame
boundary while the next preamble arrives, with random backpressure of at
least 50% ready duty between stalls, at every FFT size and guard. Within this
figure no sample and no beat is lost. A longer stall can overrun the sample
buffer, and the frame in progress is then cut with end status 1.

The output unit holds 48 beats in its FIFO and one in the output register,
3,888 bits of flops, the most that stays below the 4,096 bits at which the
memory rule moves an array onto SRAM macros. A final pass held by the output
delays the release of its slot and, through the transform and pilot report
of the symbol that takes the slot, the passes of the next symbol. At N = 256
with 50% random ready per clock the FIFO fills about 117 clocks into a final
pass, which then runs about 63 clocks longer, and the slot loop keeps a
margin of about 37 clocks a symbol at guard 1/16 (Sequencer, Early data
jobs).
``m_axis_tvalid``, ``m_axis_tdata``, ``m_axis_tuser`` and ``m_axis_tlast``
come from that register. A beat taken from the pass pipeline reaches
``m_axis_tvalid`` two clocks later when the FIFO is empty. When the sequencer asks to close a frame that
is open, the unit stops taking beats, sends every beat it holds, computes the
closing beat in two clocks, presents it and reports completion in the clock
after it is transferred. With no frame open, completion is reported in the
clock after the request. A frame counts as open from the clock its first beat
is taken in until its ``m_axis_tlast`` beat is transferred. The unit
reports an open frame to the sequencer (``frame_open``) from the clock after
that first beat. The sequencer never requests a close in a clock in which a
beat is taken, because it waits for the last data carrier of every symbol in
flight, so both views agree at every request.

Loss of lock and holdover
-------------------------

STATUS.LOCK_STATE shows the lock supervisor's state.

.. list-table:: Lock states
   :header-rows: 1

   * - state
     - entered when
   * - 0 searching
     - reset, a datapath reset, a failed or refused header, the end of a
       frame's timeline (its last data symbol's samples have arrived), an
       overrun cut, a detection that ends a frame in holdover
   * - 1 header
     - a candidate passes the cross-correlation (DETECT event)
   * - 2 locked
     - a good header, unless a loss of lock from an input power drop was
       declared since the candidate passed, or RECOVER_RUN good marks in a
       row in holdover (RELOCK event)
   * - 3 holdover
     - loss of lock while locked, or a good header after a loss of lock
       from an input power drop since the candidate passed

Every data symbol carries a quality mark from its own pilot report. The
mark is bad in any of these cases:

* The combined pilot SNR is below LOCK_LEVEL.SNR_LOW, or it is both more
  than 15 dB below the recent SNR of the frame and below SNR_LOW + 12 dB.
  The recent SNR starts at the signaling symbol's and moves a quarter of
  the way towards the SNR of every data symbol that is not below SNR_LOW.
  An SNR_LOW of 0 turns both cases off.
* The common-phase step against the tracking loop's prediction exceeds both
  LOCK_LEVEL.PHASE_JUMP and eight times the mean step of the frame's good
  symbols. The mean starts at 0 at the signaling symbol and moves half of
  the way towards a good data symbol's step when the step is larger, and a
  sixteenth of the way when it is smaller. On a static channel the limit is
  PHASE_JUMP. Under fast fading the common phase turns by tens of degrees
  from one symbol to the next, and the limit rises with it. This case is
  also a phase jump.
* The phase slope across the pilots has moved by more than PHASE_JUMP from
  the slope of the frame's last good symbol (the signaling symbol at
  first). A window that slips by d samples turns the slope by
  2 pi 12 d / N, which is 124, 112 and 135 degrees for d = 200 at N = 1024,
  512 and 256, far more than fading turns it from one symbol to the next.
  Every symbol after a slip is therefore bad until the frame ends.

Marks are set by the pilot estimator (see Pilot estimator) and are stored in
the symbol's slot descriptor before the symbol is processed. A bad mark
erases the symbol at the output, whatever the lock state.

Lock is held from a good header that enters the locked state until loss of
lock is declared. It is still held after the frame's timeline ends, while
the receiver searches for the next frame. Loss of lock is declared once while
lock is held, and logs LOCK_LOSS and counts it, from the first of these
causes:

* BAD_RUN data symbols with a bad mark in a row (LOCK_RUN.BAD_RUN, 0 counts
  as 1). The run counts reports in symbol order and starts again at every
  header, so the last symbols of a frame whose timeline has ended still
  count. A gap in the signaling symbol's window marks data symbols 1 to 3
  bad together, so with BAD_RUN of 3 or less a single run of four zeros
  there declares loss of lock, although it leaves the header and the later
  symbols sound.
* One data symbol with a phase jump.
* A failed header, or a good header refused for a spoilt acquisition (see
  Spoilt acquisitions).
* An input power drop: the AGC's level of every antenna below
  LOCK_POWER.FLOOR (a level above FLOOR, both in 0.25 dB below full scale)
  for LOCK_POWER.RUN input samples in a row. The drop starts at the first
  pair of its run, unless a fall of the signal (see the next case) holds at
  that pair or begins after it, no later than the clock in which the run
  completes. It then starts at the first pair of the first such fall, so that neither the lag of the level nor a level
  window of a weak signal that dipped below the floor by chance moves the
  start across the frame's end. The judgments against a candidate's
  acquisition span below take the run's first pair. A drop that starts before the
  frame's end by its count is declared when the run is complete, in the
  locked state and also after the frame's timeline has ended, until the
  next candidate passes the cross-correlation. In the header state that end
  is not yet known. A drop that starts before the end of the frame's first
  data symbol is declared when the run is complete, and one that starts
  later is judged against the frame's end once a good header gives it, as
  in the locked state. When a candidate passes the cross-correlation, a
  drop that reaches into its frame is declared at once: one that still
  holds, or one that started at or after the start of the candidate's
  acquisition span or lasted 64 samples into it (see Spoilt acquisitions).
  A drop that started at or after the frame's end and ended before that is
  a pause of the transmitter between frames and declares nothing.
* A fall of the signal at the frame's end. For every antenna the supervisor
  keeps a running level R in sixteenths of a decibel below full scale. The
  first AGC level L of the antenna after a reset or a datapath reset sets R
  to 4L and leaves the antenna not fallen. Every later level marks the
  antenna fallen when 4L > R + 80 (L more than 5 dB below R) and not fallen
  otherwise, and then sets R to R + floor((4L - R) / 4). The marks are in
  force from the clock after the level, as the floor comparison is. A fall
  begins in the first clock in which every antenna is fallen, at the newest
  pair of that clock, and lasts while every antenna stays fallen. The fall is
  recorded in the first clock in which it lasts, the level of every antenna
  is below LOCK_POWER.FLOOR and the header has given the frame's end by its
  count E, if it began at or after E - (N + G) and before E. A recorded fall
  is declared in the first later clock in which the missed-frame watch that
  follows the frame's timeline runs (see below), so only after a frame whose
  timeline ended in the locked state. The record is dropped when a candidate
  passes the cross-correlation and at a datapath reset. A signal dropout into
  noise over the last data symbol is declared this way even when its noise
  lies too close to the floor to complete a power drop, or falls below the
  floor only after E. A pause of the transmitter from E is not, because every
  level window that ends before E holds only signal, and a level window of a
  weak signal that reads just below the floor is no fall either.
* A slipped timeline: the cross-correlation places a candidate's preamble
  more than 16 samples before the end by count of the last frame that had a
  good header, which can only happen when input samples were lost. A slip of
  up to G + 16 samples is not seen this way. The judgment waits for that
  frame's last mark. Unless that frame ended in holdover, the candidate is
  taken only when the detector's halves check found its preamble whole and
  its halves are at most 0.25 in log2 worse than that frame's were, and is
  otherwise rejected (FALSE_ALARM with detail 1), whatever the frame's
  latest mark, because the lost samples may include part of its own
  preamble. A slip therefore costs the frame it hits and not the one after,
  unless it also cuts that frame's preamble or puts it more than N/8 before
  the end while the last mark is good (see Spoilt acquisitions). A slip of k samples into the next frame's cyclic prefix leaves its
  preamble whole but moves its coarse position about k/2 samples later, so
  the cross-correlation still reaches it while k/2 and the detector's own
  coarse error together stay within the allowed error E of the window that
  the detector settings give for N (127 samples at N = 1024).
* A moved timeline: the cross-correlation places a candidate's preamble more
  than 64 samples before where the last locked frame's timing puts it
  (p + 64 < E + G). This catches a slip within a long guard, which is not
  early. The candidate is still taken.
* A missed frame: after a locked frame's timeline ends, no candidate passes
  the cross-correlation within 3.5 symbol periods while the input is not
  paused. The symbol period here is the one that the next acquisition will
  use (see Configuration), which is that frame's until a FRAME write made
  during the frame applies. The input is paused once the AGC level
  of every antenna has been above LOCK_POWER.FLOOR minus 36 (9 dB nearer full scale
  than the floor, and 0 for a FLOOR of 36 or less) for LOCK_POWER.RUN input
  samples in a row. The noise of a pause lies only the antenna's SNR below
  the AGC target, so at the reset values a pause is seen on an antenna at
  10 dB SNR or more. The count is in input samples from the end of the
  timeline. It is 0 while the input is paused and starts again from the
  first sample after every pause, and the limit is then 3 periods, so a
  pause of the transmitter between frames keeps lock however long it is,
  unless it ends the transmission (below). The limit is 2.5 periods
  instead after an input stop, no candidate being judged: 512 clocks or
  more with no input sample, ending in the frame's last data symbol or
  later. A slip stops the input, because its lost samples take their time,
  so a slip that hides the next preamble is declared 2.5 periods after the
  end of the timeline, and its lost samples add to that. The input streams
  must therefore carry samples at the converter's rate. A source that
  stops for 512 clocks or more without losing samples is taken as one that
  slipped. One symbol
  period of that frame (N + G samples) in all paused is taken as the end of
  the transmission, and lock is released without an event. A gap between
  frames that is not seen as a pause costs a loss of lock.
* A bad mark reported after a locked frame's timeline has ended. No later
  symbol can complete a run then, and samples lost in the last data symbol
  would otherwise be declared only by the missed-frame rule, 2.5 or 3.5
  periods after the frame.

Loss of lock is declared within four symbol periods of its cause, including
the specification's absorbed output stall. A dropout of 200 samples at the
reset configuration is declared by the power drop, about RUN + 32 samples
after it starts. One that starts at least 32 samples before the frame's end
by its count, within the last data symbol's period, is declared by the fall
of the signal at the frame's end, once the timeline has ended and the level
of every antenna has read below the floor. One that starts later may be
taken for a pause of the transmitter. The bound is two attack windows at the
reset AGC settings, because only then does a whole attack window of the
dropout close before the frame's end, whatever the windows' phase. The marks depend on the FFT and the pilot report, and a run
of two bad marks at most keeps them within the bound. The three marks that
a gap in the signaling symbol sets are not covered by this bound. The slowest cases
are those in which the next preamble is lost. A signal dropout over it is a
pause, and the missed-frame rule declares it 3 periods after the pause
ends, which the level shows about 33 samples after the signal returns
(3.78 periods for a 200-sample dropout from the end of the last frame at
N = 256 and guard 1/16, and 3.81 for one that starts 120 samples later).
A slip that hides it stops the input, so the rule declares it 2.5
periods after the end of the timeline, and the slip's own lost samples add
to that (3.28 periods for a 200-sample slip from 10 samples before the end
at N = 256). A signal dropout from the start of the next guard can also leave
a candidate on what remains of the preamble, whose failed header then
declares the loss about four periods after the dropout.

A slip that starts within about 150 samples of a frame's end can leave the
last data symbol's mark good although its window holds samples of the next
frame. The last data symbol of a frame whose timeline ends while lock is
held, if its mark is good, is therefore processed only once the
missed-frame watch has stopped (the tail check). It is erased when the watch
stops with evidence of lost samples: a candidate that passes the
cross-correlation at a refined position p with p - G + 16 < W, where W is
the end of that symbol's FFT window and G the candidate's own guard (the
candidate's guard, less 16 samples of refinement error, lies inside the
window); a loss of lock from a slipped or moved timeline; or a loss of lock
from a missed frame when no candidate was taken, or when one that was taken
lay before the frame's end by count. None of these erases it when the AGC
level of some antenna was more than 3 dB below the target (above
LOCK_POWER.FLOOR minus 44, at the reset values) for LOCK_POWER.RUN samples
in a row after the end of the timeline, a dip, unless the input also
stopped. Only a slip puts samples of the next frame into the window, and a
slip stops the input. A signal dropout over the next preamble is a dip, so
it leaves a complete last symbol with a good mark as data. The symbol is
also erased by a fall of the signal at the frame's end, in the clock that
declares it, so a dropout into noise is caught even when the symbol's mark
stays good. It is erased as well when the level of every
antenna falls below the floor within that period and, before it rises
again, every sample of an AGC attack window that began within that period
has a power below the floor and more than 14 dB below the running level R on
every antenna, as the first 14 samples after the period show. The window's
peak P (see the AGC document, Level output) shows this when P > FLOOR and
4P > R + 224, with R as it stood before that window's level. Zeros over the
end of its window do this without setting its mark. Zeros over the last
four samples of the window or more, on every antenna that carries signal,
already set the mark by the gap check, which makes this part of the tail
check redundant for them. It is kept for shorter runs. A window that straddles
the end of a transmission does not erase it while it still holds one signal
sample that fails either comparison, however weak the signal, and neither
does a signal whose level was already below the floor before the period,
such as one stepped down inside its preamble. The symbol is also erased when the input stopped and resumed
before the end of its window. Otherwise it is sent as data. The wait also
ends 4.5 symbol periods (as for the missed-frame count)
of input after the timeline's end, or one symbol period at the top
rate after the input stops, and the symbol is then sent as data unless lock
was lost. The symbol keeps its place in the output order and leaves about
two symbol periods later than it would without the check.

A slip near the end of an earlier data symbol s moves the window of s + 1 as
a whole, which turns the slope of its pilots and marks it bad. When the
report of s + 1 is bad, with an SNR at or above SNR_LOW and a pilot slope
that differs from the slope of s by more than PHASE_JUMP, symbol s is erased
as well, and every data symbol waits for the report of the next one for
this. A slip in the guard of s + 1 erases s the same way. A slip of at most 16 + G/8 samples at a frame's end (18 samples at
N = 256 and 24 at N = 1024, guard 1/16) is not seen, and leaves at most 16
samples of the next frame's guard in the window. A change of the first path
between frames by more than 16 + G/8 samples erases the last symbol although
no sample was lost.

In holdover the frame's timeline, the NCO and the tracking loops carry on.
Symbols are transformed, processed and sent in order, the bad ones as
erasures, and the tracking loop ignores the reports of bad symbols.
RECOVER_RUN good marks in a row (LOCK_RUN.RECOVER_RUN, 0 counts as 1),
counted from the loss of lock, return the receiver to locked and log RELOCK.
After a loss from an input power drop, only the marks of data symbols whose
FFT jobs were issued after the loss count, because the symbols already in
flight report after the drop is seen. A frame that reaches the end of its
timeline in holdover ends normally, with end status 0, and the receiver
searches.

In holdover the detector searches live. A detection at the head of the
detector's queue whose position lies at or after the end of the frame's
signaling symbol, and whose samples are still buffered, ends the frame as a
frame boundary does, provided that the latest quality mark reported for the
frame is bad. While the latest mark is good the frame is recovering, and
detections are dropped as stale, because the detector also fires on data
symbols now and then and such a detection would end a frame that is about to
relock. A detection that lies within 1.5 symbol periods after the end of a
short input power drop (shorter than one symbol period) is taken as the
dropout's edge and dropped. The data symbols whose FFT windows end before the
detection's position, and those whose FFT jobs were issued before the
detection was taken, are processed and sent. At the first data symbol with no
job yet whose window ends at or after the position, the frame is closed by
the closing beat with end status 3 (FRAME_CUT event, detail 3). The detection
is then judged as a candidate from the searching state. If it is rejected, a
false alarm is counted and the receiver searches. No candidate is judged
while a frame's timeline is running, so a false alarm in holdover costs the
rest of that frame. After a frame that ended in holdover, the stale-detection
rule of a frame boundary does not apply.

Spoilt acquisitions
~~~~~~~~~~~~~~~~~~~

A frame is acquired only from a preamble, seed and signaling symbol that
arrived whole and within range, as far as three rules can tell:

* Halves: while the end by count of the last frame with a good header is
  recorded, the detector compares the two halves of the N samples from the
  refined position, and of the window half a guard earlier, with the best
  window of the detection's run (Preamble detector, Halves check). A
  candidate whose halves do not match within that margin is refused at its
  judgment (FALSE_ALARM with detail 2). The refusal is no loss of lock by
  itself, does not stop the missed-frame watch, and is no evidence of lost
  samples for the tail check.
* Input power: an input power drop over the samples from the start of the
  window of the preamble or seed job that seeds the frame's estimate (see
  Range, whose half seed job does not move this start) to the end of the
  signaling symbol's window, after which the level came back before the header
  result, refuses the frame's good header (HDR_OK, then FALSE_ALARM with
  detail 3). A drop that started earlier counts when it lasts 64 samples
  into that span, the lag of the input level. The level has come back when
  the level of every antenna has risen by 10 dB or more above its weakest
  level of the last 256 to 512 input samples since the drop began, at or
  after the start of the span. A level from before the drop, such as a
  quieter gap before the frame, never counts as the weakest. The drop has
  declared the loss of lock if its run completed in the header state or before the candidate passed,
  while lock was held. Otherwise the refusal declares it while lock is held.
* Range: an antenna whose block of the FFT job that seeds the frame's
  estimate, or of the signaling job, is out of range is left out of the
  frame. The seeding job is the preamble job when the cross-correlation's
  offset lies in 0 to G and the seed job otherwise (Sequencer,
  Acquisition), so its window starts at the coarse position or at
  p - G/8. When some antenna's block of that job is out of range, the
  sequencer issues a half seed job, which reads the samples p - G/8 + N/2
  to p - G/8 + N - 1 twice per antenna. The half seed job then seeds the
  estimate instead and is the seeding job for this rule. A block is out of
  range when at least N/4 of the N samples that it reads are out of range.
  A sample is out of range when it is clipped or when its gain
  compensation clamps the I or the Q part (FFT, Gain compensation). It is
  clipped when the I or the Q part of the raw sample, as buffered before
  the derotation, is at least CLIP_LEVEL x 2^(IN_W-8) or at most minus
  that (AGC_LEVEL.CLIP_LEVEL, as it stood in the clock before the FFT takes
  the sample), which is the AGC's own clip test. A CLIP_LEVEL of 0 clips
  nothing. Clamps in the butterflies and rotations, which FFT_SAT also
  counts, are not counted here. The good header is refused (HDR_OK, then
  FALSE_ALARM with detail 4) only when every antenna of the build is left
  out, which in a one-antenna build means that its one antenna is. A header
  that the input power rule also refuses is logged with detail 3. While
  lock is held, the refusal declares the loss of lock. An antenna left out
  of a frame that is taken is no event, is not counted and declares
  nothing.

An antenna left out of a frame contributes nothing to its data symbols.
The FFT takes its samples as zero in every data job of the frame, and the
pilot estimator reads the pilots that it stored for that antenna from the
seed and the signaling symbol as zero. Its channel estimates, virtual
pilots, pilot report terms and noise variance are therefore zero in every
pass, and the combiner gives exactly the result of the other antenna alone.
The signaling symbol is decoded before the decision and combines every
antenna.

A signal dropout comes back, while a step down of the received level holds
its level until the AGC follows it. No gain step is taken from the
detector's run to the header result, so a step down inside the span shows
no rise by then and the frame is taken. The drop has declared a loss of
lock, so the frame starts in holdover and relocks on its marks. A step up
forms no drop. A signal dropout forms a drop only where the antenna's SNR
exceeds the 14 dB between the AGC target and the floor at the reset values,
and its level comes back by that SNR within about 64 samples of the
signal's return. A 20 microsecond dropout that counts for the span has
therefore come back by the header result. At the reset AGC settings the
decay raises the level by at most 1 dB in 256 samples, so within the 512
samples that the weakest level reaches back it rises by at most 2 dB, and
the AGC's slow recovery after a step down never makes a return.

A frame that arrives far above the AGC target clips until the attack has
stepped the gain down, for example after a quiet spell in which the decay
has raised the gain code to 63. The gain is not frozen before the
detector's run, so these steps can fall inside the preamble. Samples taken
before a step clip at the converter, and those after it are referred to the
tag of the window's first sample and clamp at the FFT input (FFT, Gain
compensation). The first seeding job is then out of range, and the half
seed job reads only samples from N/2 after the seed window's start on,
with their own first tag as reference. After a quiet spell the attack's
last step comes within about 30 samples after the preamble's useful part
starts, well before p - G/8 + N/2, so the half seed job is in range and
the frame is taken. When the attack ends before the seeding window
starts, as it can within a guard of 1/4, no half seed job is needed. A
large step up of the received level inside the second half of the seed
window or inside the signaling window clips too, because the gain is held
from the detector's run to the header result. The data symbols then reach
the estimate at another level than the seed, once the attack has followed
the step. The estimate is then wrong while the pilot reports of the data
symbols stay good, so without the rule the frame would leave as data with
confident wrong bits. When only one antenna steps up, as one that returns
from a fade while the other holds, only that antenna is left out and the
frame is received on the other. The count
leaves a short clipped stretch alone: after one step the window can start
on samples a few dB over full scale, whose clipping spoils little, while the
case above amplifies every sample after its steps by 12 to 29 dB, and a
step up of 20 dB clips more than half the samples after it. A settled
signal at the reset target of -16 dBFS reaches the reset clip level only
beyond 8 standard deviations of a part, so a clean frame is not refused at
the reset values.

A step of the input level that clips nothing refuses no frame, but it
leaves the signaling symbol's pilots at another level than the data
symbols whenever it falls between the seeding window and the first data
symbol's window. The data symbols that interpolate from those pilots would
then leave with wrong bits under good marks, so a level step rule compares
the input level of the two windows. An antenna's level referred to its
input is A = L + 4g in quarter decibels, L being the AGC's level output
(AGC, Level output) and g its gain code in the clock of that level. The
input pairs are counted in blocks of 128 on the pair index, and a block
takes the first eight levels whose strobe comes while the newest pair lies
in it, keeping the sum S of their A and their count c. The seeding block
is the first block that starts at or after the first sample of the window
that seeds the estimate, and the data block the first that starts at or
after the first sample of data symbol 1's window. When the candidate passes
the cross-correlation after the data block has begun, the block open in
that clock serves instead, provided that it ends inside data symbol 1's
window. In the clock in which the newest pair leaves the data block, a step
is found when every antenna has at least four levels in each block and

  S_d c_s > S_s c_d + 16 c_s c_d on every antenna (a step down), or
  S_s c_d > S_d c_s + 16 c_s c_d on every antenna (a step up),

with d for the data block and s for the seeding block, which is a
difference of the means of more than 4 dB. There is no result when no
block of data symbol 1's window is left open or ahead when the candidate
passes the cross-correlation, or when the seeding block lies 32 blocks or
more before the data block (16 at N_MAX of 512 or 256). The result holds
until the next candidate passes the cross-correlation. A step is no loss of
lock. The pilot estimator then keeps
the signaling symbol's pilots out of every data symbol's estimate (Pilot
estimator, Bookkeeping), so data symbols 1 to 3 hold the pilots of data
symbol 4 backward, at the new level, instead of interpolating from them. A
step inside the seeding block is seen in part, and the signaling window
then has the new level already. Not seen are a step of 4 dB or less, a
step of one antenna while another keeps its level, and a step inside the
first data symbol's window. The means of eight levels of a settled signal
spread by about 0.4 dB, so by estimate a step of 6 dB is missed in about
one frame in 6,000 at N = 256. Under fast fading every antenna's level can move by
more than 4 dB between the two blocks (at N = 512 and 1.6 kHz in 1 of 7
acquisitions), and such a frame then holds instead of
interpolating the signaling symbol's pilots.

A refused frame sends nothing, and the next frame is acquired as usual, so
after a dropout the next correct header comes within two frames. Not
refused are a cut of the last eighth of the useful part or of its last G/2
samples, a cut that also spoils every window of the detection's run, a
signal dropout that the input level does not show as a drop (shorter than
LOCK_POWER.RUN samples), a drop whose run completes after the header
result, a drop that has not come back by the header result, a dropout that
rises by less than 10 dB on some antenna, and a dropout followed by another
drop before the candidate passes. A drop that has not come back is a step
down, or a dropout that began in the signaling window and lasts longer than
the time from the span's end to the header result (about 200 samples at
N = 256 and 500 at N = 1024). The latter leaves the seed whole, and its data
symbols are erased by their bad marks while it lasts. A dropout rises by
less than 10 dB where the signal before it had less than 10 dB SNR, as
after a step down, or on an antenna in a fade that deep. A step down and
back up by 10 dB or more inside the span cannot be told from a dropout by
the level, and its frame is refused.

A frame that starts close to the first sample taken after the hardware
reset or a datapath reset is acquired from the samples buffered since then,
which no window of its acquisition reaches before (Sequencer, Acquisition).
A coarse position before that sample is raised to it, and the
cross-correlation searches only the positions from it on, so the frame can
still be taken when its preamble is buffered from the middle of its cyclic
prefix on. A candidate that needs a seed or half seed job and whose refined
position lies less than G/8 after that sample is rejected (FALSE_ALARM with
detail 5).

None of this stalls the output. A datapath reset returns the supervisor to
searching and releases lock without an event. The clock of every decision,
the counts and their corners are given in the Lock supervisor section of the
sequencer document.

The FFT window of data symbol s is the N samples from
p + (s + 1)(N + G) - G/8, where p is the refined position of the frame's
preamble, moved by the sampling-clock tracking's window moves applied before
its job (see Sequencer).

Registers
---------

The APB4 port follows the AMBA APB4 protocol. A transfer is a setup clock
(``psel`` high, ``penable`` low) followed by two access clocks (``psel`` and
``penable`` high). The transfer acts in the first access clock. A write
changes its register at the end of that clock, and a read takes its value in
that clock, which is also when a read of EVENT removes its entry. ``pready``
is low in the first access clock and high in the second, in which the
transfer completes with ``prdata`` and ``pslverr``. Every transfer therefore has exactly one wait state, and
``pready``, ``prdata``, ``pslverr`` and ``irq`` come from flip-flops.
``prdata`` is 0 except in the clock that completes a read.

While the block is in hardware reset ``pready`` is low, so no transfer
completes until the reset ends. A transfer that is still in its access phase
when the reset ends is taken as if the first clock after the reset were its
setup clock, so it completes in the third clock after the reset. The register
map has 32-bit registers at word addresses.

* A write changes only the bytes whose ``pstrb`` bit is set.
* An access to an address that holds no register completes with
  ``pslverr`` high. A read of it returns 0 and a write is ignored.
* A write to a read-only field is ignored and raises no error.
* Bits outside the fields read as 0 and ignore writes.
* RW fields read back what was written. W1C fields are cleared by writing 1
  and keep their value where 0 is written. W1P fields start an action when 1
  is written and read as 0.
* A read of EVENT removes the entry it returns from the event log. No other
  read has a side effect.
* A datapath reset leaves every register, counter and the event log as they
  are.
* A read of a status field returns its value in the read's first access
  clock. STATUS.LOCK_STATE changes in the second clock after the strobe that
  causes the change (the clock that the lock stage stream writes), and
  STATUS.CFG_ERROR as given in the Sequencer document.

.. include:: registers.rst

The header registers hold the last result delivered by the header decoder,
good or failed, from the clock after it is delivered. The twelve counters of
the COUNTER array are 32 bits wide, start at 0 after the hardware reset,
saturate at 0xFFFFFFFF and are set to 0 by writing CONTROL.CNT_CLEAR.

.. list-table:: Counters
   :header-rows: 1

   * - index
     - counter
     - counts
   * - 0
     - DETECT
     - detections taken from the detector's queue, stale ones included
   * - 1
     - FALSE_ALARM
     - detections rejected by the integer CFO search or the
       cross-correlation, and candidates rejected as early
   * - 2
     - HDR_OK
     - good headers
   * - 3
     - HDR_FAIL
     - failed headers
   * - 4
     - LOCK_LOSS
     - losses of lock, one per LOCK_LOSS event
   * - 5
     - OVERRUN
     - frames cut for lost samples
   * - 6
     - SKEW
     - input skew errors
   * - 7
     - FFT_SAT
     - FFT jobs that saturated
   * - 8
     - LLR_SAT
     - output beats with a saturated LLR lane
   * - 9
     - FRAME_OUT
     - beats with ``m_axis_tlast`` transferred, closing beats included
   * - 10
     - FRAME_CUT
     - close requests while a frame is open at the output
   * - 11
     - ERASED
     - data symbols sent as erasures

The meaning of each configuration field, its scale and its effect are given
in the section of the unit that reads it. The reset
values form a working configuration for N = 256 with a 1/16 guard. Note that
the recommended DET.PLATEAU_MIN is N/16, so software must change it together
with FRAME.LOG2N.

Configuration writes reach a frame only through the sequencer. The FFT size
and guard are taken when the receiver is idle (searching with no candidate
and no detection waiting), so a write while idle applies at once and the
detector restarts at the new size, while a write during an acquisition or a
frame applies from the next acquisition. A FRAME value that the build cannot
run (guard code 3, or log2 N outside 8 to log2 N_MAX) sets STATUS.CFG_ERROR,
logs a CFG_ERROR event and leaves the last valid size and guard in use. The
detector then stops until a valid value is written, and a frame in flight
finishes with its own configuration.

Event log and interrupt
-----------------------

The event log is a queue of 16 entries. Each entry holds the event code, a
12-bit detail and the value of TIME in the clock the event was logged. At
most one event is logged per clock. Reading EVENT returns the code and detail
of the oldest entry and removes it, and EVENT_TIME then returns that entry's
time stamp. A read of EVENT when the log is empty returns code 15 and detail
0, completes without error and leaves EVENT_TIME unchanged. When an event is
logged into a full log, the oldest entry is dropped and EVENT_STATUS.OVERFLOW
is set.

.. list-table:: Event codes
   :header-rows: 1

   * - code
     - event
     - detail
   * - 0
     - DETECT, a candidate frame is accepted by the cross-correlation
     - 0
   * - 1
     - FALSE_ALARM, a detection is rejected
     - 1 for a candidate rejected as early (slipped timeline), 2 for a
       candidate refused by the halves check, 3 for a good header refused
       after an input power drop over its acquisition, 4 for a good header
       refused for a seeding or signaling transform out of range on every
       antenna, 5 for a candidate whose seed window would start before the
       first buffered sample, else 0
   * - 2
     - HDR_OK, a good header
     - bits 6:4 header status, bits 3:0 corrected bits
   * - 3
     - HDR_FAIL, a failed header
     - as HDR_OK
   * - 4
     - LOCK_LOSS, loss of lock
     - 0
   * - 5
     - RELOCK, holdover ends with good pilots
     - 0
   * - 6
     - FRAME_END, the last data symbol of a frame has arrived
     - 0
   * - 7
     - FRAME_CUT, a frame is cut for lost samples or ended in holdover by a
       detection
     - the end status of its closing beat (1 or 3)
   * - 8
     - SKEW, input skew overflow
     - 0
   * - 9
     - CFG_ERROR, the FRAME register holds an invalid configuration
     - 0

TIME reads 0 in the first clock after the hardware reset ends and adds 1 in
every clock, wrapping at 2^32. A read of TIME returns its value in the read's
first access clock. An entry's time stamp is TIME in the clock in which it is
logged, and a read of EVENT in a later clock returns it.

Every event has a strobe, a one-clock signal in the clock in which its cause
is decided (the Sequencer document lists them). The lock supervisor
registers the strobe and raises the event in the next clock, its decision
clock, and hands it to the log, which logs it in the clock after that. An
event that waits for no other is therefore logged two clocks after its
strobe. LOCK_LOSS and RELOCK are raised in the clock in which the supervisor
decides them, which is the clock after the strobe of the report, header
result or candidate that causes them, or the clock after the pair that
completes a power drop or a missed-frame count. One event is handed to the
log per clock. Events that are waiting are handed over in this order, among
all that wait and not only among those raised together: header result,
false alarm, frame end, frame cut, configuration error, skew, detect, lock
loss, relock.

A counter counts its strobe's event three clocks after the strobe, or four
for the counters of the lock supervisor: a read whose first access clock is
at least that many clocks after the strobe shows it. A write of
CONTROL.CNT_CLEAR whose first access clock is A replaces every counter at
the end of clock A + 1 with the increment it would have added then (0 or 1),
and reads from A + 2 on show it.

.. list-table:: Counter strobes
   :header-rows: 1

   * - counter
     - strobe
     - clocks
   * - DETECT
     - a detection leaves the detector's queue
     - 3
   * - FALSE_ALARM
     - a rejecting response of the integer search or cross-correlation, a
       candidate rejected as early or refused, a candidate rejected for a
       seed window before the first buffered sample, or a refused header
     - 3
   * - HDR_OK, HDR_FAIL
     - the header decoder's result
     - 4
   * - LOCK_LOSS
     - the clock before the lock supervisor decides the loss
     - 4
   * - OVERRUN
     - an overrun cut is decided
     - 3
   * - SKEW
     - the input pairing reports a skew error
     - 3
   * - FFT_SAT
     - the FFT reports a job done with its saturation flag
     - 3
   * - LLR_SAT
     - a final-pass beat with a saturated LLR lane enters the pass
       pipeline's own two-entry output FIFO, ahead of the output unit's
       FIFO (the strobe follows one clock later)
     - 4
   * - FRAME_OUT
     - a beat with ``m_axis_tlast`` is transferred
     - 3
   * - FRAME_CUT
     - a close request in a clock in which the output has a frame open,
       from the clock in which its first beat is taken to the clock in which
       its ``m_axis_tlast`` beat is transferred
     - 3
   * - ERASED
     - the pass pipeline accepts the final pass of a data symbol with a bad
       mark, or one erased by the rules of Loss of lock and holdover (a
       moved successor, the tail check)
     - 3

Bit k of IRQ_STATUS is set in the clock after an event of code k is logged,
and cleared by writing 1 to it. ``irq`` is high in the clock after any bit of
IRQ_STATUS and the same bit of IRQ_ENABLE are both set, and low in the clock
after none is.

Resets
------

The hardware reset (``rst_n`` low) acts asynchronously and is released three
rising edges of ``clk`` after ``rst_n`` rises. Every flop of the block,
``s_axis_tready`` included, is released from a synchronized stage, so a rise
of ``rst_n`` close to a clock edge can delay the release by one clock but
never lets a port accept a transfer while the logic behind it is in reset. In
reset ``s_axis_tready``, ``m_axis_tvalid``, ``gain_update``, ``pready`` and
``irq`` are low and ``gain_code`` is 0. From the first clock after the reset ends, both input
streams and the APB port accept transfers.

The datapath reset is started by writing 1 to CONTROL.DP_RESET, and the same
sequence follows a skew error. It returns every unit to idle and empties
every buffer while the registers keep running:

#. No new pass over a symbol is started, the pass in progress finishes and
   its beats enter the output, and the detector stops.
#. If a frame is open at the output, every beat already in the output FIFO
   is sent, followed by the closing beat with end status 2. No closing beat
   follows when the frame's ``m_axis_tlast`` beat is among the beats sent,
   and FRAME_CUT counts the request all the same.
#. The block is cleared for two clocks. ``s_axis_tready`` is low in these
   two clocks only, and the input streams are accepted up to that point.
#. The receiver searches again with the configuration in the registers.

.. list-table:: What each reset clears
   :header-rows: 1

   * - state
     - hardware reset
     - datapath reset
   * - registers, counters, event log, IRQ_STATUS, TIME
     - reset values
     - kept
   * - header registers
     - 0
     - kept
   * - sample pair index
     - 0
     - kept, pairing resumes at the stream that is ahead
   * - sample buffer, symbol buffer, FFT, passes, header decoder
     - empty, idle
     - empty, idle
   * - frame in progress at the output
     - dropped
     - closed by the closing beat
   * - beat presented on the output
     - withdrawn
     - kept until transferred
   * - gain code
     - 0, then ``init_gain`` at the first update
     - ``init_gain`` at the next update
   * - NCO frequency
     - 0
     - CFO_INIT

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - requests in the same clock or overlapping
     - outcome
   * - an event sets an IRQ_STATUS bit while a write clears it
     - the bit stays set
   * - an event overflows the log while a write clears
       EVENT_STATUS.OVERFLOW
     - OVERFLOW stays set
   * - a counter increments in the clock in which a write of
       CONTROL.CNT_CLEAR completes
     - the counter reads 1
   * - an event is logged into a full log while EVENT is read
     - the read entry is removed, the new one is kept, nothing is dropped
       and OVERFLOW is unchanged
   * - an event is logged into an empty log while EVENT is read
     - the read returns code 15, and the new entry is kept
   * - EVENT is read while the log is empty
     - code 15, detail 0, no error, EVENT_TIME unchanged
   * - a configuration write while a frame is in flight
     - the frame finishes with its own configuration, the write applies to
       the next acquisition
   * - a configuration write while searching with no candidate
     - applies at once
   * - CONTROL.DP_RESET written, or a skew error, while a datapath reset is
       in progress
     - no second datapath reset starts, and a skew error is still counted
       and logged
   * - a datapath reset while the output is stalled with a beat presented
     - the beat stays presented, the rest of the frame and the closing beat
       follow once the output is ready, and the block is cleared only after
       the closing beat has been transferred
   * - an APB access during the hardware reset
     - ``pready`` stays low until the reset ends
