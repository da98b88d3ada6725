Design review
=============

The architecture plan was reviewed before design work by reviewers who had
no part in it, working concrete cases through it. A second set of cases came
later from a reading of the plan and the requirements. Each row gives the
failing case, its severity, the fix or the reason for none, and the test or
run that covers it. "Not yet covered" means that no test covering the case
passes today, and the case stands in the known issues of the README.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - A late header at a frame boundary loses the next frame (N = 256,
       guard 1/16, frames A, B with L = 1 and C back to back, three
       iterations: B's header lands after C's preamble plateau).
     - high
     - The detector queues detections while a header is pending and the AGC
       freeze is raised again. The sequencer takes the first one at or after
       the frame's end once L is known, and issues no job past the frame's
       end (Sequencer, Acquisition).
     - top-level tests b2b_frames and b2b_boundary_stall (A with L = 12, a
       one-symbol output stall at the A/B boundary, three iterations), pass
   * - Cross-correlation before the integer CFO is removed fails at a CFO of
       4 spacings at N = 1024.
     - high
     - Preamble FFT at the coarse timing, then the integer search, then the
       cross-correlation with the total CFO removed (Sequencer,
       Acquisition).
     - top-level test cfo_1024_int4, passes
   * - The preamble seed has the wrong phase when the integer CFO is not zero
       (N = 256, m = 2, window start 64 mod 128).
     - high
     - The NCO anchor is placed at the preamble window's start, so the
       window start relative to the anchor is zero and the integer offset is
       a pure bin shift. The seed is read at bin k + m and rotated by the
       ramp of the timing refinement (Pilot estimator).
     - pilot estimator testbench (seeding with m = 2 and -4 and several timing offsets), passes. Top-level
       test preamble_seed (m = 2, eight window positions), passes
   * - The NCO phase taken as frequency times absolute index steps on every
       tracking update.
     - high
     - Phase anchor (index, phase) advanced at the old frequency before each
       tracking change (Frequency recovery).
     - frequency recovery testbench (three tracking updates, no phase step at the derotator output), passes
   * - A timing-window move breaks time interpolation (20 ppm at N = 1024).
     - medium
     - Cumulative window shift in each job and slot descriptor, stored
       pilots rotated by the matching ramp (Pilot estimator). The sequencer
       does not move the window yet, so the shift is always zero.
     - pilot estimator testbench (window shifts of 0, +1 and -2 samples), passes
   * - Configuration sampled while the old frame is still in flight runs the
       old frame's last symbols at the new size.
     - high
     - Frame context captured at detection and carried in every job and slot
       descriptor (Sequencer, Configuration in use).
     - top-level test cfg_midframe, passes
   * - A datapath reset withdraws tvalid in mid-frame and never closes the
       frame.
     - medium
     - A presented beat stays until accepted, and an open frame is closed by
       one closing beat before the reset (Sequencer, Datapath reset and
       flush; Interface).
     - top-level test dp_reset_stall, passes
   * - Loss-of-lock cuts drop symbols, and the order property is too weak.
     - medium
     - Holdover never cuts a frame for its own sake. Bad symbols leave as
       erasures in their place, and the checked property is the exact beat
       sequence per frame (Interface, Output order). Only a detection in
       holdover ends such a frame early, with whole symbols and the
       lost-lock closing beat.
     - top-level scoreboard (exact sequence) and the output order
       assertions of the top level in every top-level test; top-level test
       dropout_256_signal_data, passes
   * - The pilot memory holds one frame, so A's tail is interpolated from
       B's pilots.
     - high
     - Two pilot-memory banks chosen by frame parity. The sequencer starts a
       frame only when no symbol of the frame with the same parity is still
       queued (Sequencer, Acquisition).
     - pilot estimator testbench (a frame's tail streamed while the next frame is seeded), passes
   * - FFT reads at 5/8 of the sample-buffer port leave 4% margin.
     - high
     - Two sample pairs per sample-buffer word, bursts at one sample per
       clock from half the accesses (Sample buffer).
     - sample buffer testbench (bursts of 256 to 1,024 beats at one per clock with writes at the full input rate), passes
   * - A buffer of 4 x N_MAX is marginal for N_MAX = 256.
     - medium
     - Depth 4 x N_MAX and at least 2,048 sample pairs (Sample buffer).
     - sample buffer testbench at N_MAX = 256 (depth 2,048), passes

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - Holdover erases good symbols and can send the damaged one as valid
       data, because the slot descriptor carries no quality mark.
     - high
     - Each slot descriptor holds the symbol's own noise variance and bad
       mark, filled from its pilot report before the symbol is processed, and
       erasure follows that mark alone (Sequencer, Pass scheduling).
     - top-level tests bad_symbol_single and bad_symbol_pair, pass
   * - A configuration written while searching is never applied, so the
       receiver can search forever at the old size.
     - high
     - While idle (no candidate, no detection waiting) the configuration in
       use follows every valid write at once (Sequencer, Configuration in
       use).
     - top-level test cfg_idle, passes
   * - Symbols transformed past a short frame's end corrupt its pilots,
       tracking and lock state.
     - high
     - No data-symbol FFT starts before the frame's header has been decoded
       (Sequencer, Acquisition). The samples wait in the sample buffer.
     - top-level tests b2b_frames, b2b_frames_iter3 and b2b_boundary_stall (B with L = 1 between A and C), pass
   * - A real preamble latched behind a false alarm or a failed header is
       lost.
     - high
     - Detections stay queued while a candidate is judged, and after a
       rejection or a failed header the oldest one still buffered is taken
       before the live search (Sequencer, Acquisition).
     - top-level test false_alarm, passes
   * - The combiner ignores unequal antenna noise and misses the combining
       target by 4.8 dB.
     - high
     - Each antenna's sample and estimate are scaled by the inverse of its
       noise standard deviation before MRC (Pass pipeline).
     - pass pipeline testbench (unequal noise: combined MER 20.2 to 20.5 dB against 20.41 dB), passes
   * - A datapath reset permanently misaligns antenna streams that arrive
       with a skew.
     - medium
     - The input pairing keeps the relative sample count of the streams
       across the reset and discards samples of the stream that is behind
       until the indices match (Interface).
     - input pairing testbench (clear with a skew), passes

Integration
-----------

These cases were found by the top-level tests once the whole receiver ran.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - A gain step inside a preamble's detector run (a decay step after a
       gap, or an attack step on a peak of the signaling symbol) blanks the
       run, the plateau rule discards it and the frame is lost.
     - high
     - The detector holds the AGC while a run is in progress and until its
       detection is queued, and a blanked sample restarts the run instead of
       discarding it (Preamble detector, Plateau rule and AGC hold).
     - top-level tests hdr_errors and e2e_256_random_init, detector
       testbench (hold check), pass
   * - The coarse position of a preamble that directly follows a frame lands
       a few samples before that frame's end, and the sequencer drops the
       detection as stale.
     - high
     - A detection is stale only when it lies more than N/8 before the end
       of the last good frame (Sequencer, Acquisition).
     - top-level test e2e_256_random_init, passes
   * - The last data symbol of a frame joins the next preamble's run, and
       the run centre moves the coarse position out of the
       cross-correlation window (61 samples early at N = 256).
     - high
     - A run longer than 5N/4 is placed by its last 5N/4 samples (Preamble
       detector, Plateau rule).
     - top-level test e2e_256_g4, passes

Loss of lock and holdover
-------------------------

The loss-of-lock, holdover and output-order rules were reviewed on their own
before they were built. The findings are numbered after the first review's.

.. list-table::
   :header-rows: 1
   :widths: 4 26 8 34 28

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 12
     - Interpolating across a bad symbol needs pilots five to seven symbols
       ahead (N = 1024, guard 1/16, symbol 10 bad, pilot phase 2: symbol 7
       needs the pilots of symbol 14, which cannot be transformed before 7
       frees its slot), so waiting deadlocks into an overrun.
     - high
     - Symbols b-3 to b-1 hold b-4's pilots one-sided with the phase
       correction, the pilot memory keeps b-4's pilots, and b+1 to b+3
       interpolate between b-4 and b+4 (Pilot estimator). The scheduler
       waits for the pilot reports, not only the FFTs, of the lookahead
       symbols, so every mark is known when a symbol is processed
       (Sequencer, Pass scheduling).
     - top-level tests bad_symbol_single and bad_symbol_pair, pass
   * - 13
     - A candidate judged in parallel with a frame in holdover needs a slot
       that the old frame never frees (N = 1024, L = 255, holdover at
       symbol 40, detection during 42).
     - high
     - No candidate is judged in parallel. A detection in holdover ends the
       frame as a frame boundary does, with whole symbols and the closing
       beat with the lost-lock status, and the candidate is judged as from
       searching (Interface, Loss of lock and holdover; Sequencer, Holdover
       ending).
     - top-level tests holdover_false_alarm and slip_long_holdover, pass
   * - 14
     - A 200-sample dropout may set no mark (a dropout inside a 1/4 guard at
       N = 1024), a run of three marks is never reached, and a slip flagged
       on the third mark lands at 4.35 symbol periods with the absorbed
       stall.
     - medium
     - An input power drop detector on the AGC's level of every antenna
       (LOCK_POWER), a mark run of at most two, and the four-period bound
       counting the absorbed stall (Interface, Loss of lock and holdover).
     - top-level tests dropout_256_signal_data,
       dropout_256_signal_preamble, dropout_256_signal_signaling,
       dropout_256_signal_guard, dropout_256_slip_data,
       dropout_256_slip_signaling, dropout_256_signal_one_ant_stall,
       dropout_1024_signal_guard, dropout_1024_signal_data_stall,
       dropout_1024_slip_data, dropout_1024_slip_preamble_stall and
       dropout_1024_slip_one_ant, pass
   * - 15
     - One NCO anchor shared by two frame contexts steps the old frame's
       phase when the candidate's frequency differs.
     - medium
     - Removed with finding 13. The NCO is set for a candidate only once no
       FFT job of the old frame is outstanding, and tracking runs only in a
       frame's data symbols.
     - top-level test holdover_false_alarm (the frames after the candidate
       in holdover delivered whole), passes
   * - 16
     - "Symbols 1 to j whole" cannot hold for a datapath reset in
       mid-symbol (N = 256, output stalled at carrier 40 of symbol 3).
     - low
     - A datapath reset or skew flush closes an in-order prefix that may end
       at any carrier with the closing beat at the next carrier. Overflow
       and holdover endings keep whole symbols. The output order
       assertions of the top level state exactly this (Interface, Output
       order).
     - top-level tests dp_reset_midsymbol and dp_reset_holdover, pass

Detector metric on signs
------------------------

A detection metric on the signs of the delayed products, normalized by the
largest possible sum of the window, was proposed to make the run immune to
level steps inside the preamble, with the run taken at 15/16 of the
threshold and reaching it once. A fresh review of that change found the
cases below with a floating-point model of the metric. The change was
withdrawn, and the detector keeps the energy-normalized metric. The sign
correlation beside the linear one in the cross-correlation drew no finding
and stays (Preamble detector, Cross-correlation).

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - Noise at N = 256 with two antennas and T = 51: the metric exceeds
       the threshold with a probability of 4e-5 per sample, and 45 runs
       passed the plateau rule in 84,000,000 samples, about one failing
       200,000-sample noise run in ten.
     - high
     - Sign metric withdrawn. The energy-normalized metric gave no
       detection in the noise runs of the detection target.
     - top-level tests acq_noise_256, acq_noise_512 and acq_noise_1024,
       pass; make detect (noise at every N, no detection)
   * - The one-antenna build at 0 dB: the sign plateau of 1/3 lies against
       T = 77 (0.3), and 69% of frames were detected at N = 256 (84% at
       N = 1024).
     - high
     - Sign metric withdrawn.
     - not yet covered (no top-level detection run of the one-antenna
       build at 0 dB with a level step)
   * - One antenna in a deep null: the sign sum counts it at full weight and
       halves the plateau to 1/6, below T = 0.2 (23% of frames detected at
       N = 256).
     - high
     - Sign metric withdrawn.
     - not yet covered (the deep-null runs of the combining target are at
       20 dB, and no run switches an antenna off during acquisition)
   * - A constant or DC-biased antenna that is switched off gives sign
       products of +1 and a metric of 0.5 or more, one false alarm after
       another.
     - medium
     - Sign metric withdrawn. The energy-normalized metric weights such an
       antenna by its small energy.
     - not yet covered
   * - The fractional CFO taken at the largest linear abs(P) of a run whose
       extent no longer depends on level picks windows dominated by loud
       products of a step next to the preamble (9% of frames more than 0.2
       spacing off with a 20 dB step just after the preamble at N = 256).
     - medium
     - Sign metric withdrawn, so the run ends where the energy-normalized
       metric falls, as before.
     - unit detector testbench (largest angle error 0.060 spacing at
       N = 256 with 12 gain steps), passes

Early candidates after a slip
-----------------------------

A slip of 200 samples that starts within about 150 samples of a frame's end
was never flagged at N = 1024 with one antenna and the absorbed stall, and
in one placement the next frame was acquired late from its cut preamble and
delivered with bit errors. The proposed fix judged a slipped timeline on the
cross-correlation's refined position p against E + G (E the end by count of
the last frame with a good header, G the guard) and rejected such an early
candidate while the frame-boundary rule applies. A fresh review of that
change, given the requirements and the changed plan alone, found the cases
below. The change was amended before its RTL was merged: a candidate is
early when p + 16 < E, and it is rejected with FALSE_ALARM (detail 1) and a
loss of lock if lock is held (Loss of lock and holdover in the interface
document, Counters and events in the sequencer document).

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - Back-to-back frames on two paths with a delay d inside the guard and
       more than 16 samples: the cross-correlation takes the later path in
       frame F and the earlier one in frame B, so B's p + 16 falls before
       E + G and a good frame would be rejected with a false loss of lock.
     - high
     - Amended: early only when p + 16 < E, which a path change within the
       guard cannot reach. A slip of up to G + 16 samples is therefore not
       seen by this rule, as the interface document states.
     - not yet covered by a directed run (no back-to-back run whose
       strongest path changes between frames); b2b_frames, b2b_frames_iter3,
       b2b_boundary_stall and random_1 to random_10 pass with the rule
   * - F's last data symbol, whose window holds up to about 150 samples of
       the next preamble after the slip, keeps a good mark and is sent as
       data.
     - high
     - Not fixed. Holding the last symbol's final pass until the next
       detection is judged was too large a change for this work. Written in
       the interface document as a limit, and listed in the README.
     - not covered: top.dropout_1024_slip_tail_1ant_stall passes (slip
       flagged, the next frame rejected and the one after it delivered),
       but its bit check leaves out every symbol that the slip touched
   * - Clock drift of +-50 ppm over a frame of 255 symbols moves the next
       frame by up to 16.4 samples if E does not follow the window moves.
     - medium
     - E moves with every window move of its frame, as the sequencer keeps
       it, and the documents say so.
     - sco_1024_p50 and sco_1024_m50 (guard 1/16) pass; guard 1/4 at
       -50 ppm was not run
   * - A dropout of zeros (not a slip) over B's guard and preamble start, or
       a slip while F's last mark is bad from a fade, lets a damaged B be
       acquired late, with good marks.
     - medium
     - Not fixed. The proposed check of B's own preamble halves was not
       built. Listed in the README.
     - not yet covered
   * - A slip of 200 samples starting 140 samples before E: B's coarse
       position lies more than N/8 before E, so B is dropped as stale and
       the loss of lock comes only from the missed-frame rule, at about
       3.6 symbol periods.
     - low
     - Specified as the path of such slips, with the missed-frame rule's
       worst case (4.34 periods at N = 256, a known miss).
     - make dropout on the amended design (144 placements, worst flag 4.34
       periods, every run flagged, a correct header within 2 frames)
   * - The record of the last good frame's end is kept across a datapath
       reset or a long pause, so the first frame after it could be judged
       early.
     - low
     - The record is cleared by both resets and by the lock supervisor's
       release at the end of a transmission.
     - not yet covered by a directed run; dp_reset_holdover and
       hw_reset_traffic pass
   * - The events and lock states of an early rejection were not given.
     - low
     - No DETECT event, the state stays searching, FALSE_ALARM with detail
       1, then LOCK_LOSS if lock is held; the judgment waits for the last
       frame's last mark. Added to the lock-state table.
     - top.dropout_1024_slip_tail_1ant_stall and
       top.dropout_1024_slip_end_1ant_stall, whose event logs, counters and
       lock states are compared with the model, pass

Tail check and end record
-------------------------

The early-candidate rules left the last data symbol of a frame as data after
a slip near its end, a slip that hides the next preamble was declared late
at N = 256, and the record of the last frame's end was never dropped after a
loss of lock with no release. The change that replaced them holds the last
data symbol until the next candidate, or the lack of one, shows whether a
slip put samples of the next frame into its window. It was reviewed, with
the requirements alone, before its RTL. A trial build run on the directed
tests before the review came back showed that judging detections inside
the last data symbol (instead of dropping those more than N/8 before the
end) turns detections on data into losses of lock on clean frames, so that
part was withdrawn with the rule that made such a rejection a loss of lock.
The rules are in the interface document (Loss of lock and holdover) and the
sequencer document (Counters and events, Pass scheduling, Tail check).

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - A slip at the end of symbol s < L (N = 1024, guard 1/16, 200 samples
       from 150 samples before the end of L - 1) leaves s with a good mark
       while s + 1 is marked bad by its moved window, so s is sent as
       corrupt data.
     - high
     - Every data symbol waits for the report of the next one. When that
       report is bad, with an SNR at or above SNR_LOW and a pilot slope
       turned from s's by more than PHASE_JUMP, s is erased as well. A slip
       in the guard of s + 1 then erases s too, which costs one symbol.
     - top-level test dropout_1024_slip_prev_erase, passes
   * - The hold of the last symbol has no bound when the input stream stops,
       or when the level dips into pauses shorter than the quiet count, so L
       never leaves.
     - high
     - The hold ends, as data unless lock was lost, once the input reaches
       E + 9P/2 or after 8P clocks with no pair, whichever comes first, and
       no pause restarts it.
     - not covered by a directed run (no test stops the input stream in
       the hold)
   * - At N = 1024, guard 1/4, a 200-sample slip in L's tail is not early
       (d <= G + 16): L is erased by the intrude flag, B is acquired and no
       loss of lock is declared.
     - high
     - A candidate that passes more than 64 samples before where the last
       frame's timing puts it (p + 64 < E + G) is a loss of lock, and the
       candidate is still taken. 64 samples is the allowance for a change
       of the first path between frames.
     - top-level test dropout_1024_g4_slip_end (slip from 60 samples before
       the end: LOCK_LOSS from the moved candidate at 1.82 periods, L
       erased), passes; in dropout_1024_g4_slip_tail (from 132 before) L's
       own mark was bad and lock was lost at its report
   * - The intrude limit used the last frame's guard for the next frame's,
       so a change of guard between frames could hide a slip or erase a good
       symbol.
     - high
     - The limit is p - G + 16 < W, with G the candidate's own guard (the
       search configuration, known before its header) and W from the back-off
       of the frame that recorded E, kept with E.
     - not covered by a directed run (no test changes the guard between
       frames)
   * - A loss of lock of any cause during the watch erases a good L: the end
       of a transmission at an SNR where no pause is seen, a next preamble
       rejected at 0 dB, a slip after L's window.
     - medium
     - Partly fixed. Only evidence of lost samples sets the verdict: a
       candidate inside L's window, a slipped or moved candidate, a missed
       frame with no candidate taken, or one whose candidates all lay before
       E. A power drop or a bad mark after the end no longer erases L. The
       end of a transmission at an SNR where no pause is seen still erases
       it (no candidate is taken), because the input level against the last
       frame's, which would tell that end from a hidden preamble, was not
       built.
     - dropout_1024_zeros_next_preamble and dropout_256_zeros_next_preamble
       (no symbol of F erased); record_expiry (6 dB, the last symbols of
       both frames erased)
   * - The 5P/2 missed-frame limit declares a loss of lock for a gap between
       frames of 1.2 to 2.2 periods that is not seen as a pause (6 dB SNR).
     - medium
     - The 5P/2 limit was withdrawn after the RTL, when the deep-null runs
       showed this false loss of lock for their gap between frames. Only the
       7P/2 count decides a missed frame, as before the change, so a slip
       that hides the next preamble at N = 256 is again flagged late (4.46
       periods against 4). The level condition that would tell a gap from a
       hidden preamble was not built.
     - deep_null_off and deep_null_atten (no loss of lock in the design);
       dropout_256_slip_tail_erase fails on the late flag, a known failure
   * - The early rule rejects a next frame whose preamble arrived whole
       (slip ending before its useful part), so a frame is lost.
     - medium
     - Not fixed. A check of the preamble's two halves at the refined
       position would take such frames, and was not built. The first good
       header comes two frames after the slip, which the requirements allow.
     - dropout_1024_slip_tail_erase (B rejected, C delivered)
   * - A configuration write during the hold was unspecified.
     - medium
     - Every limit of the watch and the hold is computed from E and the
       period of the context in use, never from the registers. That is the
       last frame's context until a candidate is taken, and the candidate's
       from then on. L runs with the context in its slot descriptor. A write
       therefore applies from the next acquisition. Stated in the sequencer
       document.
     - not covered by a directed run
   * - A datapath reset during the hold was described as both releasing and
       flushing L.
     - low
     - The clear drops the watch, the hold's bound, the verdict and the
       taken flag, and the flush empties the pass queue, so nothing is
       released.
     - not covered by a directed run; dp_reset_holdover passes
   * - Figures of the change were wrong in four places (the tail's contents
       in case 1, 2P + G/8 for the next signaling symbol, path changes at
       guard 1/4, hidden preambles at N = 512).
     - low
     - Corrected in the documents.
     - none needed
   * - Back-to-back frames whose passes run late (N = 256, three iterations,
       1.6 kHz fading): the last data job was accepted 3.57 periods after E,
       so the missed frame at E + 5P/2 fired at once with the next preamble
       waiting in the queue, and the last symbol was erased. Found by a
       verification run after the RTL, not by the review.
     - high
     - The E + 5P/2 limit was first held off while a detection waited or a
       candidate was in flight, then withdrawn with the row above. The
       hold's bound counts from the watch's start.
     - mer_gain_ci_256_it3_ti1: no LOCK_LOSS in the design
   * - Judging detections inside the last data symbol makes detections on
       data symbols (a repeating pilot comb) cost losses of lock.
     - low
     - Withdrawn before the review came back: the stale rule stays at N/8
       before E, and a rejected candidate is not a loss of lock.
     - dropout_256_slip_small_erase (clean frames before the slip, no loss
       of lock)

Halves check and spoilt acquisitions
------------------------------------

The early rule rejected a next frame whose preamble had arrived whole, and
a frame taken from a preamble or signaling symbol that a signal dropout had
spoilt was delivered with bit errors under good marks (rows of Early
candidates after a slip and of Tail check and end record above). The change
judges the two halves of the preamble from the detector's own sums and
refuses the good header of a frame whose seed or signaling window an input
power drop covered (Preamble detector, Halves check, and Loss of lock and
holdover, Spoilt acquisitions, in the interface document). A probe of the
design's sums showed before the RTL that the halves alone cannot refuse the
two failing runs of make dropout, so the power rule was added to the plan.
The changed plan was given, with the requirements, to a reviewer who had
no part in it. A trial RTL was run on the directed tests while the review
was out. The plan was amended as below, and the RTL was committed with the
amendments. A later change, in the last rows, takes a step of the received
level inside the span, and was reviewed in the same way.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - A level rise of 30 dB at the 125th sample of the second half of the
       next preamble (N = 256, guard 1/16, 20 dB): the window at p gives
       q = 3.07 in log2, while windows up to G earlier hold no step and set
       the run's best near 0, so a whole preamble is refused.
     - high
     - The better of the windows that end at p + N - 1 and half a guard
       earlier is judged. A rise in the last G/2 samples of either half
       then lies outside the earlier window, or at the start of its other
       half, where it costs little. A step earlier in a half is in every
       window of the run.
     - dropout_256_step_next_half, dropout_256_step_next_end and
       dropout_1024_g4_step_next_half: B is judged whole in all three (the
       level table's limit keeps the step small in the sums). The last two
       deliver B with bit errors under good marks, as the design before the
       change does, and are known failures
   * - The ring covered 2N samples, and at N = 256 an early candidate behind
       the last frame's passes with an output stall of one symbol period is
       answered about 7,000 clocks after its window, later than the ring's
       4,032 clocks, so a whole preamble is rejected.
     - medium
     - Groups of N/32 samples, so the ring covers 4N (8,064 clocks at
       N = 256). The reach is stated, and a check that is not known judges
       the candidate as before the change.
     - not covered by a directed run
   * - A validity flag was stored with Q but not used, and a blanked sample
       could leave a stale entry.
     - medium
     - The flag was withdrawn before the RTL. Q is formed for every sample
       from N - 1 after a restart, blanked or not, so no entry is stale.
     - none needed
   * - Only the latest drop was compared with the span, so an earlier drop
       over the preamble followed by a second one in data symbol 1 before
       the header left a spoilt acquisition taken.
     - medium
     - The spoilt flag is set when the candidate passes and by every drop
       that counts while the header is awaited, and stays set until the
       next candidate. Two drops that both complete before the candidate
       passes remain a stated limit.
     - not covered by a directed run (no test makes two drops)
   * - A drop confined to the cyclic prefix (N = 1024, guard 1/4, a drop
       from p - 256 to p - 57) refused a whole frame, and such a refusal
       could end lock with no LOCK_LOSS, because a drop before the
       candidate's coarse position declares nothing.
     - medium
     - The span starts at the window that seeds the estimate (the coarse
       position or p - G/8), an earlier drop counts only when it lasts 64
       samples into the span, drops are kept outside frames, and a refusal
       while lock is still held declares a loss of lock.
     - not covered by a directed run
   * - LOCK_POWER writes during an acquisition were not covered by the
       register rules.
     - low
     - FLOOR and RUN are read in every clock, as by the other power rules,
       and the documents say so.
     - none needed
   * - The span first started at p - G: the AGC level of the first frame
       after the lead-in still read the silence 33 samples into the guard,
       which refused that frame. Found by a run of the trial RTL before the
       review came back.
     - high
     - An earlier drop counts only 64 samples into the span.
     - the first frame of every top-level run; top.dropout_1024_slip_early_whole
   * - An early candidate whose slip ended 95 samples into its useful
       part (N = 1024, one antenna, slip from 41 samples before E) was
       taken as whole, because every window of its run held the same cut
       (Q 8 to 9 against a best of 8). It was refined 42 samples late and
       delivered with 640 bit errors in 28,124 under good marks. Found by a
       directed run after the RTL.
     - high
     - An early candidate must also match within 0.25 in log2 the level of
       the frame that recorded E (0 on that channel), so it is rejected as
       before the change.
     - top.dropout_1024_slip_end_1ant_stall, passes
   * - An early candidate whose slip left 12 samples of its guard was
       refined 66 samples early, into the samples before the slip, and
       taken as whole (level 10 against a best of 9); its data windows
       reached 10 samples into the previous symbol, every data symbol was
       erased, and a second loss of lock was declared. Found by a directed
       run after the RTL.
     - medium
     - The same level test against the last frame (0) rejects it, as
       before the change.
     - top.dropout_1024_slip_tail_jump and top.dropout_1024_slip_guard_whole,
       pass
   * - A step of the received level of -20 dB on both antennas in the
       middle of a preamble's useful part (acq_step_window, N = 256 and
       1024, frame 4) held the level 6 dB below LOCK_POWER.FLOOR while the
       gain was frozen. The drop counted for the span, and the frame's good
       header was refused (FALSE_ALARM detail 3), so a frame with no lost
       sample was lost. The requirements name such a step as a corner case.
     - high
     - A drop over the span refuses the header only when the level of
       every antenna came back by 10 dB before the header result. No gain
       step is taken from the detector's run to the header result, so a
       step down shows no rise, while a dropout in the span has come back.
     - top.acq_step_window_256 and top.acq_step_window_1024 (the step is
       taken); top.dropout_256_signal_spoilt and
       top.dropout_512_signal_spoilt_stall (the dropout is still refused)
   * - The plan held the gain only to pair u(1) - G, before every header
       result, so a decay after it (or across an output stall or a frame
       boundary) could end a step's drop before a late header result and
       refuse the frame.
     - high
     - No fault in the design: after u(1) - G no gain step is enabled until
       the good header result arms the step points. The rule now states
       that the gain is held to the header result.
     - top.acq_step_window_256 and top.acq_step_window_1024 (no stall)
   * - A step down of 20 dB followed by a dropout over the seed window kept
       the level below the floor, so the drop never ended and the spoilt
       seed was taken under the first form of the amendment, which judged
       the end of the drop.
     - high
     - The return of the level by 10 dB on every antenna replaces the end
       of the drop. The dropout takes the level down by the stepped
       signal's SNR and back, which is seen from 10 dB SNR.
     - not covered by a directed run. A probe with the step 100 samples
       before B refused B, but its step also ends lock in F, which fails
       the dropout run's own checks, so it is not a committed run
   * - A step that left the level within a decibel of the floor (after
       part of the AGC's decay before the freeze) could end its drop on a
       single level window, and an antenna coming out of a fade could end
       a drop that a step on the other antenna held. Both refused a good
       frame.
     - medium
     - The return needs a 10 dB rise on every antenna, which neither noise
       around the floor nor one antenna gives.
     - not covered by a directed run
   * - A write of LOCK_POWER.RUN above the run, or of FLOOR, ended a drop
       during an acquisition and refused its header with no change of the
       input.
     - medium
     - A write makes no rise of the level, so it cannot spoil an
       acquisition by itself.
     - not covered by a directed run
   * - A step down and back up by 10 dB or more inside the span is refused
       as a dropout.
     - medium
     - None. The level cannot tell it from a signal dropout at that SNR,
       and the case is stated as a limit.
     - not covered by a directed run
   * - The plan gave a 20 microsecond dropout that outlasts the header
       result as a new case, but a dropout that counts for the span starts
       before its end and the header result comes at least about 200
       samples later, so it has always come back.
     - low
     - The case is stated for dropouts longer than the time from the span's
       end to the header result.
     - none needed
   * - With the return rule, a step down before a frame's preamble and a
       dropout over it refused that frame, as it should, and also the next
       frame, whose preamble lay under the same drop of the step, because
       the dropout's return stayed recorded. Found by a probe of the trial
       RTL (N = 256, step of -20 dB 100 samples before B, the dropout of
       dropout_256_signal_spoilt).
     - medium
     - The return's pair is kept, and a return counts only at or after
       the start of the span.
     - the same probe, not a committed run (B refused, C delivered)
   * - The plan's spoilt flag read "the drop does not hold in both that
       clock and the one before", which has two readings.
     - low
     - The flag is defined anew from the kept drop and the back flag.
     - none needed

Automatic time interpolation
----------------------------

The pilot estimator's own choice between linear time interpolation and
frequency interpolation alone (Pilot estimator, Choice of time
interpolation) was reviewed with the requirements before it was built. The
findings are numbered after the earlier reviews.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - 17: frequency interpolation alone aliases echoes that the guard
       allows. N = 512, guard 1/8, two equal paths 50 samples apart,
       1.6 kHz: the pilots of one symbol, 12 carriers apart, resolve only
       N/12 = 43 samples, so the second path folds and no pass recovers.
     - high
     - Frequency only is allowed only when the preamble estimate is flat,
       its deviation from a straight line over 12 carriers more than 6 dB
       below the estimate. This case gives a deviation near +0.8 in log2,
       so every symbol stays linear at any Doppler.
     - unit.pilot_estimator (two equal paths N/8 apart at N = 1024 under
       fading, no symbol in frequency-only mode); mer_dr17_512_ti1 and
       mer_dr17_512_ti2 of ``make mer-ci`` (the automatic run must equal
       the forced linear one), equal beat for beat on cb83806
   * - 18: a choice judged on the four-symbol interpolation does not fit
       the holds at a frame's end and beside a bad symbol. N = 1024, guard
       1/16, 276 Hz: linear interpolation errs by about -27 dB, but symbol L
       holds three pilot phases one-sided for 1 to 3 symbols (-17.5, -11.5
       and -8 dB), so its SINR falls to about 11.5 dB.
     - high
     - The choice is made per data symbol on the case that each pilot
       phase of that symbol takes (interpolation over 4 or 8 symbols,
       extrapolation, backward or forward hold), each with its own error
       term, and the largest term is compared with the frequency level.
     - unit.pilot_estimator (fading and static frames, both modes chosen
       where expected); mer_dr18_1024_ti0, mer_dr18_1024_ti1 and
       mer_dr18_1024_ti2 of ``make mer-ci`` (frames of 5 data symbols,
       where the tail dominates: 17.87 dB automatic, 17.87 dB frequency
       only, 15.69 dB linear on cb83806); bad_symbol_held_1024_it0 of
       ``make lock-mer`` (the neighbours of a bad symbol)

Soft symbols after a poor estimate
----------------------------------

Findings 17 and 18 of the plan's review concern the pilot estimator's
choice of time interpolation. Finding 19, below, concerns re-estimation.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - Soft symbols are as hard as sign decisions after a poor first
       estimate. The last symbol of a frame at N = 1024, guard 1/16 and
       276 Hz holds pilots one-sided, so its estimate is off by 0.06 at a
       noise variance of 0.01. A wrong 16QAM decision 0.1 past a boundary
       gets an LLR of about 13, a tanh near 1 and a variance near 0, so it
       pulls its neighbours' estimate with full weight.
     - medium
     - The noise variance of every pass is the pilot report's plus the
       mean squared error of the pass's estimate, taken as that of one
       least-squares pilot for the first pass and measured at the interior
       pilots for every later pass, where the re-estimate leaves the pilot's
       own value out (Pass pipeline, Noise variance of a pass). The soft
       symbols of the later passes are then as uncertain as their
       estimate. The first pass still sees only the pilot report's noise.
       The quality mark stays on the pilot SNR.
     - unit.pass_pipeline, held estimate (estimate error 0.06, noise 0.01,
       16QAM, three iterations): the second pass's wrong decisions carry at
       least 1.25 times the variance that the pilot report's noise alone
       gives them, passes. unit.pass_held, the same estimates: the variance
       of every later pass must hold at least half the true error of the
       estimate it follows, which fails in 20 of 144 passes (a known
       failure). Top-level tests bad_symbol_held_1024_it0 and
       bad_symbol_held_1024_it3 (held neighbours of a bad symbol at 276 Hz,
       with and without iterations) pass, and in ``make lock-mer-ci`` the
       held neighbours measure 28.06 dB with three iterations against
       26.71 dB without

Detector level table
--------------------

The per-block level table in front of the running sums (Preamble detector,
Running sums) and the run that goes on across blanked samples (Preamble
detector, Plateau rule) were given, with the requirements, to one reviewer
who had no part in them. The reviewer built a floating-point model of the
text, which reproduced the skew of the former limit-only taps (24 to 33
misses in 150 placements of a 20 dB step across the preamble at N = 1024)
and found no miss with the level table at N = 256, 512 and 1024, with two
antennas, one antenna and one antenna 30 dB down. The reviewer found the
scale consistent between the addition and the subtraction of a sample, the
table wide and deep enough, and the new plateau rule sound against the AGC
hold.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - Steady noise at 181 rms per part (N = 256, two antennas, T = 51):
       the block energy's bit length alternates between 22 and 23, so the
       shift flips by 6 dB from block to block, with four blocks in each
       half-window. The metric passed the threshold on 387 samples in 40
       runs of 200,000 (162 with the former taps), and 5 of 100 noise runs
       with level steps gave a detection (1 of 100 before).
     - medium
     - A block keeps the previous block's shift while the excess D lies in
       2h to 2h + 2, so C lies 3 to 12 dB above the rms of one part. In the
       reviewer's model this gave the former figures on steady noise, and
       3 of 100 noise runs with steps gave a detection, from the samples
       that keep the old scale for 32 to 63 samples after a step.
     - unit detector testbench (noise at N = 256 and 1024); top-level
       tests acq_noise_256, acq_noise_512, acq_noise_1024 and the noise
       runs of make detect, pass (no detection at any N). The noise runs
       were not repeated at other levels across the band
   * - "C lies 3 to 9 dB above the rms of one part whatever the input
       level" is false when the antennas differ in level: with antenna 1
       in a null and antenna 0 at 500 rms, the shift is 0 and 31% of
       antenna 0's parts are limited (the mean peak metric fell from 0.50
       to 0.48 on a 0 dB frame, with no miss).
     - low
     - The text gives 3 to 12 dB for equal levels and 0 to 9 dB for the
       live antenna when the other is in a null.
     - top-level test acq_detect_null_256 and the detect_null_1024 run of
       make detect, which miss 99% for another cause (the null antenna's
       AGC raises its noise to the target) and are known failures
   * - The flip-flop total of the detector was not updated for the level
       table.
     - low
     - Total restated with the table counted by hand.
     - none, a document change

Seed job
--------

The seed job (Sequencer, Acquisition, and Pilot estimator, Preamble seed)
was built before it was reviewed. It was then given, with the requirements,
to one reviewer who had no part in it. The reviewer found the seed ramp and
bin choice, the order of the seed walk before the signaling block, the held
results across a rejected candidate, a datapath reset and a configuration
write during the seed states, and frames of one data symbol at N = 256 sound.
None of the faults below is fixed yet.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - The seed job takes the slot after the preamble job, so at a frame
       boundary it waits for the slot of symbol L-2 of the frame before and
       reads a window N + G samples older than the signaling window. N =
       256, guard 1/16, three iterations, L = 8, next frame's coarse offset
       20 samples outside 0 to G, the output stalled in the final pass of
       symbol 6: the seed window is overwritten before the slot frees, and
       the candidate is dropped with no event or counter, where without
       the seed job the frame decodes.
     - medium
     - Proposed: keep the preamble slot until the cross-correlation
       decides and hand it to the seed job, so the seed job never waits
       behind passes, and count a dropped candidate.
     - not yet covered
   * - The first transform is kept for offsets of 0 to G, so a window that
       starts G samples before the useful part takes intersymbol
       interference from an echo longer than G minus the offset (N = 256,
       G = 16, an 8-sample echo at -6 dB, coarse error -8: about -19 dB on
       every seeded carrier), while an offset just past G gets a clean seed.
     - low
     - Proposed: use the first transform only for offsets of G/8 to G/2.
     - not yet covered
   * - A seed job issued with its window 65 to about 130 samples from being
       overwritten can lose the first samples of antenna 1 at N = 1024
       while antenna 0 is read, with no cut and no event. The same gap
       exists for preamble and signaling jobs.
     - low
     - Proposed: a margin of 64 + N/8 plus the burst latency for jobs that
       are not data jobs, or a counted candidate drop.
     - not yet covered
   * - Not in the change: the slot loop at N = 256, guard 1/16, three
       iterations and time interpolation on, by the lower bounds of the
       documents, takes at least 2,338 clocks against a symbol period of
       2,176, so a 255-symbol frame would fall behind and be cut.
     - high
     - None yet. The budget runs measure only a symbol's own transform and
       passes (95.1% of the period at N = 256 and guard 1/16) and miss the
       loop through the slot and the report of s+4.
     - top-level test b2b_max_256 (two 255-symbol frames at N = 256, guard
       1/16, three iterations): both frames are cut by overrun, on the
       design before this work too; known failure

Early data jobs
---------------

At N = 256 and guard 1/16 the loop from the passes of symbol s through the
release of its slot, the transform and pilot report of symbol s + 4 and the
first pass of s + 1 took 2,339 to 2,364 clocks against a symbol period of
2,176, so back-to-back 255-symbol frames were cut by overrun. The proposed
change let a data job be accepted by the FFT before its slot was free, with
the last beat of its antenna-0 block held until the slot was taken, and
counted on an output that was always ready. A fresh reviewer, given the
requirements, the plan and the changed rules alone, found the cases below,
and the rules were amended before their RTL (Sequencer, Frame timeline).

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - N = 256, guard 1/16, back-to-back 255-symbol frames with 50% random
       output ready: the 32-beat output FIFO fills about 78 clocks into a
       final pass, which then runs about 95 to 112 clocks longer, so the
       loop of 2,076 to 2,115 clocks reaches 2,171 to 2,227 and a one-symbol
       stall is never recovered.
     - high
     - The output FIFO grows from 32 to 48 beats, the most that stays in
       flops under the memory rule. A final pass at 50% ready then fills it
       about 117 clocks in and runs about 63 clocks longer, which leaves a
       margin of about 37 clocks a symbol (the slowest pass sets break even).
       The 128 beats that the review proposed need SRAM macros behind the RAM
       wrapper, which was not done. Adding slots was not taken, because the
       symbol buffer holds four symbols per antenna by requirement.
     - b2b_max_stall_output_256, b2b_max_stall_preamble_256
   * - The budget runs measure a symbol's FFT input time plus its passes
       (about 69% at N = 256), which stays low while the loop through the
       slot exceeds the period, so they passed on the design that was cut.
     - medium
     - The budget probe also records how late every data job is accepted
       after its samples are in, and how long its input waits for the slot.
       The last eight data symbols of every frame must be within 16 clocks.
     - every budget and b2b_max run
   * - A job held for thousands of clocks with its antenna-1 block still to
       be read can have its window overwritten. If nothing cuts, the symbol
       and the three before it, which interpolate from its pilots, leave as
       data from wrong samples.
     - medium
     - The sample buffer checks every read of a burst, including the
       antenna-1 burst after the hold, against the burst's first sample.
       The last data job of a frame is never issued early, so an early job
       is always followed by a data wait in which the overrun cuts the frame.
     - output_overrun (N_MAX = 256 build, an output hold until the frame is
       cut): one early job is held 27,689 clocks while its window is
       overwritten, and the frame is cut at that job with no bit error
   * - A datapath reset during pass 1 of the head with a claim pending
       leaves the slot held at clear. If the FFT were not cleared in the same
       clock, the held beat would be taken and a stale job would complete
       into a free slot.
     - medium
     - The case cannot arise. An early job needs the head's first pass to
       be decided, and every later pass of the head is presented without a
       decision that the flush could stop, so the flush's wait for an idle
       scheduler frees the slot and the claim is taken before clear. clear
       also returns the FFT, the burst path, the frequency recovery and the
       claim to idle in the same clocks.
     - assertion a_no_claim_at_clear (lgn_seq_slots) in every run;
       dp_reset_stall resets after two early jobs
   * - The proposed margin of 64 + N/8 + 8 samples for preamble, seed and
       signaling jobs covers the FFT's reads but not the cross-correlation's,
       which reads the same samples after the integer search.
     - medium
     - None. The seed-job fixes (slot hand-over, counted drop and the margin)
       were withdrawn from this change, so the findings of the seed-job
       review above stay open with this one.
     - not covered

Missed frames after a slip and the dip
--------------------------------------

A slip that hid the next preamble at N = 256 was declared by the missed-frame
count of 3.5 periods at 4.46 periods, a signal dropout over the next preamble
erased the good last symbol of the frame before it, and zeros over the end of
a last window left that symbol with bit errors under a good mark. The
proposed change chose a shorter count of 2.5 periods while the input level
held (no dip of 3 dB below the AGC's target), kept the tail verdict clear
after a dip, and erased a last symbol whose pilot SNR fell 6 dB below that of
the two before it. A fresh review, given the requirements and the changed
rules alone, found the cases below, and the rules were amended before their
RTL (sequencer document, Input power, Missed frames and pauses and Tail
check).

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - N = 256, guard 1/16, 1.6 kHz fading on both antennas, a 200-sample
       slip from 60 samples before the end that hides the next preamble: a
       fade inside the watch is a dip, so the 3.5-period count applies and
       the slip is declared at 4.46 periods.
     - high
     - The shorter count is chosen by an input stop (512 clocks or more
       with no pair, ending in the last data symbol's period or later),
       which a slip makes and a fade does not. A dip no longer chooses a
       count.
     - make dropout (slip placements); the fading runs have no slip
   * - N = 1024, guard 1/4, L = 2, fading, a slip from 100 samples before E:
       the intrude flag is set, but a fade in the watch keeps the verdict
       clear, and the last symbol with 68 foreign samples leaves as data.
     - high
     - A dip keeps the verdict clear only when no input stop counts for
       the frame.
     - dropout_1024_g4_slip_tail and dropout_1024_g4_slip_end (static);
       not covered under fading
   * - The 6 dB SNR rule erases good last symbols under 1.6 kHz fading,
       about 3% of frames with one live antenna; the mer_gain_ci runs at
       N = 1024 showed good symbols 9.4 dB below the lower of their two
       predecessors.
     - high
     - The SNR rule is withdrawn. Zeros over the end of the last window
       are caught by the tail zero flag instead: every antenna falls below
       the floor within the last data symbol's period, shown before
       E + 16.
     - zeros_preamble_256_early and zeros_preamble_1024_early judge the
       last symbol
   * - Antenna 1 in a 30 dB null: its AGC holds its own noise at the
       target, so no gap or dropout is ever a dip of every antenna, and a
       gap of more than 299 samples at N = 256 meets the shorter count.
     - medium
     - A dip needs one antenna only, and the shorter count no longer
       depends on dips.
     - deep_null_off and deep_null_atten (no loss of lock)
   * - The pause was said to be seen at 10 dB SNR and the dip at 3 dB,
       although the two levels lie 2 dB apart.
     - low
     - The dip's SNR figure is withdrawn. The dip is stated against the
       pause level, and it no longer decides any count.
     - none needed
   * - N = 1024, guard 1/4, a slip from 60 samples before E: what is left
       of the next preamble is taken and rejected, so the missed frame after
       the stop has a candidate at or after E and sets no verdict, and the
       last symbol with samples from after the slip leaves as data. Found
       by a directed run after the RTL, not by the review.
     - high
     - The tail stop flag: a stop that ends between E - (N + G) and the end
       of the last window sets the verdict at the watch's stop, whatever the
       dip and the candidates.
     - dropout_1024_g4_slip_end; dropout_256_slip_hidden (N = 256, the
       preamble hidden, the last mark good)

Formal verification
-------------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - Frame A is cut and its closing beat is requested while the output is
       stalled. Frame B's header arrives and B is cut before A's closing
       beat has been sent. The end of A's close clears the pending close,
       so B's symbols before its cut leave without a closing beat and the
       next frame starts inside B.
     - high
     - The pass scheduler keeps the close pending when a cut arrives while
       it waits for the output to finish the earlier close (Sequencer, Pass
       scheduling).
     - formal task lost_close_32 (make formal)

Drift turn of held pilots
-------------------------

With a sampling-clock offset the pilots of another symbol carry a phase
ramp across the carriers that grows with their age, and held and
extrapolated pilots were turned for the common phase only. The proposed
turn rotates every entry that a column is built from by the drift over its
age, at a rate measured from the slope of the reports (Pilot estimator,
Drift turn and Drift rate). A fresh review of the plan, given the
requirements and the changed plan alone, found the first four cases below.
The fifth came from the floating-point receiver given the plan's rule
before the RTL, and the sixth from the merged design and model after it.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - No clock offset, N = 1024, two paths 20 samples apart fading at
       1.6 kHz: the path powers move from 1:1 to 3:1 within four symbols,
       the slope changes by 0.43 rad, and a rate of span 4 turns the held
       columns of symbol 1 by up to 6.8 rad at the band edge. The same
       wander over 16 or 128 symbols turns the tail's extrapolation by 5.6
       and 0.7 rad.
     - high
     - A rate is taken only when it lies between a floor of about 7 ppm and
       a bound of about 70 ppm (512 <= abs(R) < 5120) and the rates of three
       spans in a row agree within a quarter, so the first rate is that of
       span 8, and U is 0 otherwise. A stream with U = 0 is not rotated at
       all.
     - make mer-ci (mer_gain_ci and mer_ti_ci runs, two faded paths at
       500 Hz and 1.6 kHz, no offset); no lock-mer-ci run compares a faded
       channel with and without the turn
   * - N = 256, guard 1/16, three iterations: a stream that starts about
       20 clocks later takes that much out of the loop of passes, FFT and
       report walk, whose margin was 100 clocks (61 with the slowest pass
       set).
     - medium
     - Only streams with a drift turn take the longer way. The signaling
       symbol, mode none and every stream with U = 0 keep their values, and
       a request waits for the rate only after a report that forms one of
       its candidates (seven reports of a frame at most). With a clock
       offset the margin at N = 256 drops by about 20 clocks per stream.
       The plan's pipelining for the clock adds two clocks to every stream.
       Neither was measured with the sequencer's change.
     - not yet covered
   * - The top-level transaction model and the floating-point receiver are
       not named, so every beat of the turned symbols mismatches, and the
       MER comparison would measure the turn against a receiver without it.
     - medium
     - The transaction model and the floating-point receiver take the same
       rate, gate and turn.
     - top-level runs sco_256_p50, sco_256_m50, sco_1024_p50 and
       sco_1024_m50 and the lock-MER runs, equal to the model
   * - Frame A at +50 ppm ends with U of span 128 in bank 0. Frame C two
       frames later uses bank 0, its signaling report is bad, so it sets
       no reference, and its signaling stream takes A's rate.
     - low
     - The seed walk of a bank sets its rate to 0, and a clear sets both to
       0. Nothing is carried from one frame to the next, and the signaling
       symbol is never turned.
     - top-level run drift_bad_signaling_256 (+50 ppm, a frame that takes a
       rate, a short frame, then a frame on the same bank whose signaling
       symbol lies under noise)
   * - mer_gain_ci_512_it3_ti1 through the floating-point receiver with the
       ungated rule: 14.32 dB without the turn, 12.28 dB with it over 7
       frames, up to 4.6 dB down in a frame.
     - high
     - The gate of the first row. On the design's reports of that run one
       candidate of 24 passes it.
     - make mer-ci (mer_gain_ci_512_it3_ti1)
   * - mer_dr18_1024_ti1 (N = 1024, two paths faded at 276 Hz, no clock
       offset, frames of 5 data symbols): with agreement over two spans the
       rates of spans 2 and 4 agree in two frames, which lose 3.3 and
       3.5 dB, and the run loses 0.24 dB.
     - high
     - The rates of three spans must agree (2, 4 and 8 for the first rate),
       so frames of fewer than 8 data symbols are never turned, nor the
       first four data symbols of any frame.
     - make mer-ci (mer_dr18_1024_ti1, 15.69 dB as before the change, no
       stream turned)

Tracking loop and carrier drift
-------------------------------

These cases were found by the top-level measurements after the soft-symbol
and early-job changes. Neither changes a rule of the plan.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - N = 1024, 16QAM, 20 dB, two paths faded at 1.6 kHz, three
       iterations, frequency-only interpolation: the tracking loop at its
       reset gain of 80 follows the fading's common phase and moves the
       NCO by up to about 0.08 carrier spacings, and the intercarrier
       interference that this adds leaves a frame 1.58 dB below the
       floating-point receiver (the run 0.91 dB below).
     - high
     - TRACK.GAIN resets to 20. With gain 0 the same run is 0.01 dB above
       floating point, so a lower gain is the whole cause. At 20 the N =
       1024 fading runs mark one more symbol bad and lose lock once
       (relocked, no frame lost), as at 0 and 10 and not at 40 or 80.
     - make mer-ci (mer_gain_ci_1024_*), and the carrier drift runs
       drift_1024_1600 and drift_1024_20000 for the loop's own job
   * - N = 256, guard 1/16, 16QAM, three iterations, a 255-symbol frame
       with a carrier drift of 1.6 or 20 kHz per second: the frame was cut
       by an overrun after about 165 symbols, with the output always ready
       and with no drift too.
     - high
     - The loop of the early data jobs (Early data jobs above). With it the
       frame is delivered whole and its last quarter is within 0.2 dB of
       its first.
     - top-level runs drift_256_1600, drift_256_20000 and their
       ready100 and it0 variants

Review of the frame-end, pause, restart and skew rules
------------------------------------------------------

The changed rules of the input skew queues, the reset synchronizer, the
placement of a detector run cut by a restart, the tail zero flag, the
weakest level after a drop, the missed-frame count after a pause and the
judging of drops against a frame's end were given, with the requirements,
to a fresh reviewer, who worked concrete cases through them. The document
changes came first, but the RTL of the first tail zero flag, weakest level
and cut-run placement was written while the review ran. Its high finding
(a dropout into noise missed by the peak rule) and five medium or low
findings stand with their fixes in the three sections that follow. The
last one is below.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - Two antennas, antenna 0 at the start of its slots and antenna 1 at
       their end, 8 slots apart. Counted in accepted samples the skew
       reaches 9 and is absorbed, while a skew of 9 slots with both
       antennas in the same clock gives a skew error, so "up to 8 samples"
       counted in accepted samples does not decide the outcome.
     - low
     - The skew queues decide: a skew error comes only when a sample finds
       its queue holding 9 samples ahead of the pairs formed (Interface,
       Input streams).
     - unit input pairing cases of a skew of exactly 8 in both directions
       and of 9

Drops at the frame's end and the watch period
---------------------------------------------

These cases were worked through the rules of Input power and Missed frames
and pauses after the missed-frame count was made to stand at 0 through a
pause. E is the frame's end by count.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - N = 1024, guard 1/4, a signal dropout over E - 100 to E + 100 with
       the next preamble whole. The frame end is decided about E - 30, so
       the drop's run completes in the searching state, about E + 12. At
       the next candidate passed the drop neither holds nor lasts 64
       samples into the span, so no loss of lock is declared. The same
       window exists at N = 512 with guard 1/4 and at N = 1024 with guard
       1/8.
     - medium
     - The frame's end stays known while searching up to the next
       candidate passed, and a drop that starts before it is declared in
       the searching state as in the locked state. A pause of the
       transmitter starts at or after E (Sequencer, Input power).
     - top-level tests dropout_1024_g4_signal_end,
       dropout_1024_g8_signal_end and dropout_512_g4_signal_end (known
       failures until the model follows the rule)
   * - One drop, then more than 2^31 pairs of frames with no drop. The
       candidate-passed test compares the kept drop's pairs by modular
       difference with no bound, so the old drop reads as inside every
       span for half of each 2^32 pairs and declares a loss of lock at
       every candidate passed.
     - medium
     - The kept drop lapses once the newest pair is the sample buffer's
       depth past its latest pair, and both the candidate's drop rule and
       the spoilt rule ignore a lapsed drop. The rule "started before the
       span's end" was not added to the candidate's test, because a drop
       over the new frame's data that completes before the candidate
       passes belongs to that frame.
     - not yet covered (needs 2^31 pairs)
   * - FRAME written from N = 1024 to N = 256 during a frame, then a signal
       dropout over the next preamble. The watch period was the larger of
       the two N + G, so the missed-frame count allowed 3 periods of
       N = 1024 after the pause, and the loss came 5.40 periods of the new
       size after the dropout.
     - low
     - The watch period is N + G of the size in use, which equals the last
       candidate's until the write is registered in the first idle clock
       after the timeline ends (Sequencer, Missed frames and pauses).
     - top-level test size_change_dropout_1024 (3.78 periods, known
       failure until the model follows the rule)

Tail zero flag and the level window
-----------------------------------

The first case was found by ``make dropout`` on the merged design and traced
from the stage and pair logs. Both fixes change a rule of the lock
supervisor (Sequencer, Lock supervisor, Input power).

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - N = 256, one antenna, 25 dB, the last frame of a transmission ends
       into noise. The 16-sample level window that straddles the frame's
       end E holds three weak signal samples and 13 of noise, reads about
       14.5 dB below the signal mean, just under LOCK_POWER.FLOOR, at
       E + 13, so the tail check's zero flag is set and the good last data
       symbol leaves as 175 erasures. The window grid follows the clock of
       the last gain update, which the 48-beat output FIFO moved by 4
       samples; on the design before it the straddling window was mostly
       signal.
     - medium
     - The AGC gives the peak of each attack window, the level of its
       strongest sample, and the zero flag needs every antenna's peak below
       the floor after a fall of every antenna below it within the last
       data symbol's period. A run of zeros is still caught and a window
       holding one signal sample above the floor is not. The peak alone, as
       first proposed, erased the good last symbol of a frame stepped down
       by 20 dB inside its preamble, whose window peaks move about the
       floor, and the fall keeps that case clear. The peak costs a third
       copy of the level conversion per antenna. A dropout into noise below
       the floor is caught by the mean, which the peak of its noise samples
       misses (see the next case).
     - top-level runs frame_end_noise_256_1ant, frame_end_noise_256_2ant
       and dropout_256_signal_end_1ant_stall (the placement of make dropout
       with seed 7702), and spoilt_step_down_256_1ant and _2ant for the
       stepped frame's last symbol
   * - N = 256, guard 1/16, 16QAM, both antennas at 17 dB, a 200-sample
       dropout into noise from E - 30. The last FFT window holds 28 noise
       samples (about 9 dB SINR) and its mark stays good. The noise mean
       lies 3 dB below the floor, but one of 16 noise samples lies above
       it in 90% of windows, so the peak rule set the flag in about 3% of
       runs and the symbol left as data with bit errors.
     - high
     - The zero flag is also set by a fall by the mean whose newest pair
       lies by W + 7, so at least half of its window lies in the last FFT
       window. The window that straddles a transmission's end reads below
       the floor only with a few signal samples, so it ends later. A
       dropout into noise at or above the floor (below about 14 dB SNR at
       the reset values) is not seen by the level.
     - top-level run dropout_256_noise_last_16qam
   * - N = 256, 16QAM at 30 dB, one or two antennas. A frame follows 300 to
       400 samples of noise 30 dB below it, and the input steps down by
       20 dB inside its preamble. The step's drop began in the span, but
       the gap's noise stayed in the 256-pair blocks of the weakest level,
       so the stepped level read 10 dB above it as a return and the good
       header was refused (FALSE_ALARM detail 3).
     - high
     - The weakest level is kept from the later of the pair that starts the
       latest drop and the start of the previous block of 256 pairs, so no
       level from before the drop counts and the AGC's rise of at most 2 dB
       over two blocks after a step down never makes a return.
     - top-level runs spoilt_step_down_256_1ant and
       spoilt_step_down_256_2ant; a step down of more than 24 dB held
       until a later frame's span is not yet covered
       (spoilt_step_down_256_2ant_held_30db fails)

Cut runs after a restart
------------------------

The first case came from the review above. The placement of a run cut by
the restart of the running sums (Preamble detector, Plateau rule) and the
gain reference of the cross-correlation were then changed, and those changes
were not reviewed again.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - A cut run at 0 dB placed as a run of 15N/16 samples that ends at its
       last sample. The run ends about 0.3 N after the useful part, so the
       position came to about u - 0.15 N, 124 samples before the middle of
       the cyclic prefix at N = 1024 and guard 1/16 against the allowed 127,
       before the noise of the run's end.
     - medium
     - Lc = 7N/8 (23N/32 with one antenna), which centres the error between
       0 dB with guard 1/16 and 35 dB with guard 1/4 as the unit model
       measures it. At N = 1024 about a third of cut runs at these two ends
       still fall outside the allowed error, and no single Lc covers both.
       Not fixed there.
     - unit detector cases cut10 and cutlo10, top-level tests
       acq_restart_cut_1024 and acq_restart_cut_1024_0db
   * - Sample N - 1 blanked by an AGC step. The run starts at a later
       sample, is not marked cut and is placed by its first index.
     - medium
     - A run is cut when every valid metric from sample N - 1 up to its
       first sample is above the threshold, blanked or not.
     - unit detector cases cutblank10 and cutb10
   * - The burst for a cut run at N = 1024 starts 71 samples before the
       first pair written after the hardware reset, and every beat was
       referred to the gain tag of the burst's first beat, which was never
       written. The design rejected the candidate where the model accepted
       it.
     - medium
     - The gain reference is the beat at p + d0, the first that a
       candidate uses, and the lead beats' values are not specified. The
       span energy takes no lead beat, because an unknown lead beat stayed
       in its running sum in simulation.
     - top-level test acq_restart_cut_1024

Time interpolation choice and cut frames
----------------------------------------

A fresh reviewer was given the requirements and the changed Pilot estimator
and Sequencer sections (the residual level of the hold terms, the level
3T - 4R, and the pilots of cut symbols kept out of time interpolation) after
their RTL had been written, and worked the cases below through them.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - N = 1024, guard 1/16, a frame in holdover with a bad latest mark and
       a queued detection, early job c - 1 held with its antenna-1 block
       unread, and the output stalled for about 3 symbol periods. The
       holdover ending cuts at c, the stall overwrites the window of c - 1,
       and its overrun comes while the timeline acquires the candidate, so
       no cut follows and its report, good on antenna 0, reaches the
       interpolation of c - 4 to c - 2.
     - high
     - A holdover ending cuts at c - 1 while an FFT job is outstanding, as
       the cut of the issue rule does (Sequencer, Holdover ending). An
       overrun after the timeline has left its data symbols still cuts
       nothing, and the bookkeeping keeps only the first cut of a frame.
     - top-level test slip_long_holdover_stall_1024 shows the earlier cut,
       but no run overwrote the held window after the ending, so the
       damage itself is not yet covered
   * - N = 256, guard 1/16, two paths 3 samples apart, echo at -7 dB, both
       faded at 200 Hz, 35 dB, a bad symbol L - 2 so that L - 1 and L hold
       over 5 and 6 periods. The level 3T - 4R cancels the curvature across
       carriers with the noise, so the residual level falls to its floor
       and the holds stay linear where they lose about 10 dB against
       frequency only.
     - medium
     - The seed walk gives a curvature level V from the preamble, and each
       report takes Q 2^(V/256) out of R before 3T - 4R' is formed (Pilot
       estimator, Choice of time interpolation). A curvature that drifts
       within a frame is not followed.
     - MER runs mer_ti_curve_256_ti0, ti1, ti2 and
       mer_ti_curve_short_256_ti0, ti1, ti2 (the choice passes; every
       frame of these runs stays more than 1 dB below the floating-point
       receiver in linear mode, a known failure)
   * - N = 256, a slip of 100 samples from 60 samples before the end of the
       window of c - 1, and a stall that overruns the early job c, so the
       frame is cut at c. The successor check skips the report of c, so
       c - 1 is sent with the slipped samples under a good mark. It needs
       the two faults at once.
     - low
     - Not fixed. Comparing on antenna 0's slope alone needs a slope per
       antenna in the report, which is a larger change.
     - not yet covered

Missing samples inside a data symbol's window
---------------------------------------------

Zeros or a dropout over a few samples of a data symbol's FFT window put its
carriers about 10 log10(N/k) dB down for k missing samples in intercarrier
interference that varies over about N/k carriers, so the pilot SNR misses
most of it and the symbol can leave under a good mark with confident wrong
bits (``top.chest_zeros_window_end_256_g4``, and the placements of
``top.zeros_place_*``). Two rules that erase such a symbol were written
into the documents and given, with the requirements, to a fresh reviewer
each. Both were found broken and neither was adopted, so the design keeps
the tail check's zero flag for the frame's last data symbol alone and the
defect stays in the known issues. The findings below are kept for the next
rule.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - First rule, a zero flag per slot from the AGC's level windows (falls
       and silence within the symbol's period and rises inside its window).
       N = 256, guard 1/16, 11 zeros at the end of a window: the attack
       window that ends 2 samples after the FFT window still holds two
       signal samples above the floor, and the next one is judged 18
       samples after it, past the limits of W + 7 and E + 14. An AGC step
       at the period's end delays it further.
     - high
     - Not adopted. The flag must be taken from the window's own samples,
       not from the AGC's grid of level windows.
     - ``top.zeros_place_*`` (placements missed on the main line)
   * - First rule. A weak signal whose mean level sits at the floor: about
       one 16-sample level window in four is a fall, so nearly every data
       symbol is erased under good marks. A 20 dB step down inside a
       preamble erases the 2 to 4 symbols around the floor crossing.
     - high
     - Not adopted. An edge, not a level, must set the flag.
     - ``top.gap_weak_1024`` and ``top.gap_preamble_step_256``, which
       expect no erasure (the first fails on the present design for another
       cause, a known failure)
   * - First rule. A dropout into noise needs silence for the rule at a
       window's start (at 16 dB a noise window is silent with probability
       0.026 per antenna), and with one antenna in a deep null "every
       antenna below the floor" never holds.
     - high
     - Not adopted. Edges must be judged per antenna, over the antennas
       that carry signal.
     - not covered
   * - Second rule, a gap check in the FFT input (the quietest eight samples
       of a block below one sixteenth of their share of its power, on any
       antenna). The power is shifted down by 15 bits, so an antenna whose
       level lies 14 to 20 dB below the AGC target gives eight zero powers
       in a row and flags 15% to 100% of its blocks (a deep null of one
       antenna, and any signal near the floor).
     - high
     - Not adopted. Keep more bits of the power (a shift of 7), keep one
       flag per antenna and erase only when every antenna has a gap, or
       leave the flagged antenna out of the combining for that symbol.
     - ``top.gap_weak_1024`` and ``top.gap_null_256``
   * - Second rule. Flat Rayleigh fading at 1.6 kHz and 20 dB, guard 1/16:
       a window of about 100 us spans part of a fade, so a dip 12 dB under
       the block's mean is common, and 6% to 16% of symbols are erased at
       N = 1024 (1.5% at N = 512).
     - high
     - Not adopted. Compare the eight-sample sum with the larger of the
       64-sample sums just before and after it rather than with the
       block's mean.
     - not covered
   * - Second rule. Neighbouring samples of a block with 3N/4 + 1 active
       carriers are correlated, so the false gap rate on clean blocks is
       about 40 times the rate of eight independent samples (35 of 400,000
       blocks at N = 256, 29 of 100,000 at N = 1024), and runs of 3 to 7
       zeros still leave confident wrong bits (8 to 34 a symbol at N = 256
       and 64QAM).
     - medium
     - State the measured rate, and add a four-sample minimum against a
       local reference for short runs.
     - not covered
   * - Second rule. The signaling symbol is not checked, but its pilots
       reach data symbols 1 to 3 through their backward holds.
     - medium
     - Check the signaling block too, and mark data symbols 1 to 3 bad
       when it has a gap.
     - not covered

A third rule takes the fixes of the table and is in the design: the gap
check of each antenna block (FFT, Gap check) and the gapped term of the
mark (Pilot estimator, Quality mark). It keeps 25 bits of the power,
compares runs of eight and four samples with the larger 64-sample sum
beside them, flags each antenna on its own and erases only when every
antenna that carries signal has a gap, and checks the signaling block for
data symbols 1 to 3 (``top.gap_signaling_256``). Its review is in the
next section.

Variance of the re-estimation passes
------------------------------------

Under fading the soft output of zero or one pass is grossly overconfident
(16QAM, 20 dB, two paths at 1.6 kHz, N = 256, guard 1/16, linear time
interpolation: 58 of 23,192 bits at abs(LLR) >= 20 wrong with no pass, where
calibrated LLRs give about one). A rule in which the variance of a later
pass keeps the variance of the pass before it and adds the newly measured
error, and the second pass also takes the first pass's own error measured
three carriers either side of each interior pilot, was written into the
documents and given, with the requirements, to a fresh reviewer in each of
its two versions. Its RTL brought the calibration runs at N = 256 with one
and three passes within their bound, but on the merged design
``top.random_6`` (64QAM at 24 dB, echoes of 17 and 23 samples at N = 256,
two passes) sent 4,486 wrong bits in 22,080 in one frame against 1,887
before, and the run failed. The rule was therefore not adopted, and the
defect stays in the known issues with the calibration runs as known
failures. The findings below are kept for the next rule.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - A symbol sent with no iteration keeps the first pass's variance of
       one least-squares pilot. Under 1.6 kHz fading with linear time
       interpolation the first and last data symbols of a frame, and every
       symbol at N = 512 and 1024, carry 2 to 7 times the noise in
       estimate error (in floating point 398 wrong bits at abs(LLR) >= 20
       against 0.5 calibrated at N = 256, 124,706 against 3.3 at
       N = 1024).
     - high
     - The first pass's own error is known only after its stream has
       passed. Take the latest error measured in the frame on the same
       antenna, which needs no second walk over the columns, and run the
       calibration again.
     - the calibration runs ``mer.mer_llr_cal_*_it0_*`` (known failures)
   * - On a static channel a variance that never falls adds about half the
       noise in each later pass, so with three passes it reaches about 3
       times the noise where the true total is about 1.2 times: the CSI
       reads about 3.8 dB low and the LLRs are about 2.4 times too small.
       The error measured over six carriers also holds the curvature of a
       long echo.
     - medium
     - Take v + max(v'(p-1) - v, M - 9v/16), because a weighted mean of two
       estimates has at most the larger of their two errors, and measure
       the first pass's error over fewer carriers or against the echo's
       curvature, then run the calibration and the random runs again.
     - ``top.random_6`` (the regression above); the LLR scale on static
       channels is not covered

Range, fall, cut-run and pass-variance rules
--------------------------------------------

Four rule changes were written into the documents and given, with the
requirements, to one fresh reviewer, who read the documents as they stood
at the time of the review: the range rule of Spoilt acquisitions (in the
version that refused on a single clipped sample or any saturation), the
fall of the signal at a frame's end and the dating of a drop from it
(Loss of lock and holdover), the guard in the length of a cut detector run
(Detector), and a new noise variance of the re-estimation passes (Pass
pipeline). The RTL of each was written while the review ran. The variance
rule was built, measured and not adopted (last table).

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - Range rule with a single clip: at N = 1024 the gain is held for about
       1,600 samples from the detector's run to the end of the signaling
       window, and a fade that recovers by 5 to 8 dB in that time puts
       Gaussian peaks over the clip level. A model of the reviewer refused
       7.0% of frames at 1.6 kHz with two antennas and 25 dB SNR.
     - high
     - A job is out of range only when some antenna block has at least N/4
       samples out of range, and butterfly and rotation clamps do not
       count. Made before the review's findings were read; the fading case
       was not measured again.
     - the fading runs of ``make mer-ci`` and ``make lock-mer-ci`` (no
       range refusal is allowed there); ``top.quiet_attack_256_g8``
   * - A level step that clips nothing inside the signaling window (N = 256,
       64QAM at 30 dB, the level 10 dB down from the middle of the window)
       leaves data symbols 1 to 3 interpolating from signaling pilots that
       read a different level, 2 to 5 dB too strong on their phase-0
       columns, under good marks.
     - high
     - Fixed: the level step rule compares the input level of the seeding
       window with that of data symbol 1's window, and a step of more than
       4 dB on every antenna keeps the signaling symbol's pilots out of time
       interpolation (Interface, Spoilt acquisitions).
     - ``top.level_step_*`` (steps of 6 to 12 dB up and down at guards 1/4
       and 1/16)
   * - A frame arriving 20 dB above the target after a quiet spell at
       N = 1024, guard 1/16, whose clipping stops inside the cyclic prefix:
       the preamble job seeds from clipped samples and the frame is refused
       where a seed job at p - G/8 would be clean.
     - medium
     - Mended later by the half seed job (Sequencer, Acquisition), which
       follows a seeding job out of range and reads only the second half
       of the seed window, twice.
     - ``top.quiet_attack_*``, ``top.quiet_spell_*``
   * - A narrowband tone above 1/16 of full scale at N = 1024 saturates the
       butterflies of every preamble transform, and every frame would be
       refused.
     - low
     - Butterfly and rotation clamps do not count.
     - ``unit.fft`` (the range flag's checks)
   * - The clip test is decided at the rotator's output, so the raw parts
       travel through its stages.
     - low
     - Not changed.
     - not covered
   * - Fall at the frame's end: a clean frame whose last three samples are
       10 dB down, then noise. A level window that starts on those samples
       reads more than 14 dB below the running level with probability
       about 0.33, and such a window phase comes in about 3 of 16 frames,
       so about 2.9% of such frames lose their last symbol.
     - medium
     - Not fixed.
     - ``top.tail_weak_*``, ``top.tail_end_*`` (other draws); the case
       itself is not covered
   * - At N = 1024, guard 1/4, a dropout from E - 30 touches no sample of
       the last FFT window, yet its fall is recorded and erases the last
       symbol; a step down 10 dB at E - 20 followed by a pause declares a
       loss of lock.
     - low to medium
     - Not fixed.
     - not covered
   * - One antenna in a deep null, its noise held at the target by its own
       AGC, is never fallen, so a dropout of the live antenna at E - 30 is
       not declared by the fall.
     - low
     - Not fixed.
     - not covered
   * - A short frame whose header result comes after a fall has passed
       (the geometry of the pause tests) records no fall.
     - low
     - Not fixed.
     - not covered
   * - Cut runs with one antenna in a deep null at 0 dB: the plateau falls
       from about 0.5 to 0.25, and cut runs land about 66, 133 and 265
       samples early at N = 256, 512 and 1024, outside E.
     - medium
     - A cut run is placed from its end by the distance (1 - t / rho) N/2
       that its own best metric gives, from a table (Preamble detector,
       Plateau rule). On the detector model 1.5%, 0% and 2.8% of such cut
       runs still lie outside E at N = 256, 512 and 1024. The reviewer's
       proposal (the last sample at half the run's peak) was not studied.
     - ``make cut-runs``; top-level runs
       ``acq_cut_lead_null_1024_g16_0db_draw*`` (known failures, two without
       a detection and one refused by the cross-correlation)
   * - One antenna at N = 1024: 15% of cut runs at 0 dB and 9% at 35 dB
       lie outside E (the document's own table).
     - medium
     - The same rule, which leaves none of them outside E on the model.
     - ``make cut-runs``; the one-antenna unit build of the detector
       testbench (run by hand); top-level runs ``acq_cut_lead_1ant_1024_*``
   * - C = 33 gives an odd cut length at the formal builds' N = 32 and 64.
     - low
     - The cut length 2 (D + N/64) + G is even at every N.
     - not covered

The variance rule took, for a data symbol's first pass, v + max(9v/16, 2E)
with E the residual of the previous symbol's first pass against its own
soft symbols, and for a later pass the largest of its predecessor's excess
over v, M - 9v/16 and twice its predecessor's residual. Its RTL brought 9
of the 18 short calibration runs within their bound (5 before), but
``top.random_6`` sent 2,114 wrong bits in its second frame against 1,887,
so the rule was not adopted and the defect stays in the known issues. The
review found:

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - With no iteration, data symbol 1 gets E = 0 and the extrapolated
       last symbols get their predecessor's error, which is several times
       too low; these symbols carry the confident wrong bits.
     - high
     - Set E at the signaling pass from its own residual, and take for a
       first pass the error that the pilot estimator's plan predicts for
       holds, extrapolations and eight-symbol interpolations.
     - ``mer.mer_llr_cal_ci_*_it0_*`` (known failures)
   * - An erased previous symbol sets E = 0, although the three symbols
       after it interpolate over eight periods (about 4v of error at 16QAM,
       20 dB, 1.6 kHz, N = 256).
     - medium
     - Let an erased pass leave E unchanged.
     - not covered
   * - A later pass keeps all of its predecessor's excess, although a
       re-estimate keeps about a quarter of the prior's error; the final
       variance can overstate the error up to about 8 times and carries
       pass 0's echo curvature into the MRC weights, the mechanism of the
       ``top.random_6`` regression.
     - medium
     - Scale the carried error by the prior's share.
     - ``top.random_6``
   * - In pass 0 the residual at a pilot is 0, so the residual reads about
       20% low.
     - low
     - Leave pilot carriers out of the residual's sums.
     - not covered

Range per antenna, half seed job, gap check, cut-run placement and level step
------------------------------------------------------------------------------

Five rule changes were written into the documents before their RTL and
given, with the requirements, to three fresh reviewers: the range rule per
antenna, which leaves an antenna out of its frame (Interface, Spoilt
acquisitions), the half seed job (Sequencer, Acquisition) and the gap check
with its quality mark (FFT, Gap check, and Pilot estimator, Quality mark)
to the first; the placement of a cut detector run by its own plateau level
(Preamble detector, Plateau rule) to the second; and the level step rule
(Interface, Spoilt acquisitions, and Pilot estimator) to the third. The RTL
of each was written while its review ran, so the fixes below came after
it. The reviewers worked the documents by hand and with models of their
own, and ran no test of the design.

.. list-table:: First review: range per antenna, half seed job, gap check
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - Two antennas, N = 256, 64QAM at 30 dB, 100 zeros on antenna 1 only
       from sample 100 of data symbol 3's window. Antenna 0 has no gap, so
       the mark stays good, and symbol 3's spoilt antenna-1 pilots reach the
       time interpolation of its neighbours, whose noise variance does not
       show it. A gap in the signaling symbol on one antenna does the same
       to data symbols 1 to 3.
     - high
     - Fixed: a symbol with a gap on any antenna that has pilot power keeps
       its pilots out of time interpolation (Pilot estimator, Quality mark),
       while its data are sent with the gapped antenna at the largest noise
       variance.
     - ``top.zeros_one_ant_256_g4_sym3``, ``_g16_sym5``,
       ``_g4_signaling`` (no wrong bit at abs(LLR) >= 20; before the fix up
       to 32 a symbol)
   * - The seed's flatness sums and reference exponent take the antenna
       that is left out: a clipped antenna about 16 dB above the other
       dominates the flatness and can turn the choice of time interpolation
       to linear mode.
     - medium
     - Fixed: the seed walk leaves an antenna out of range in the block it
       seeds from out of the reference exponent and the flatness sums. An
       antenna left out only for its signaling block is still counted.
     - ``top.range_fade_return_256_g8_at100`` (A_1 12,305 against 3,565
       for antenna 0 alone before the fix)
   * - The half seed job reseeds an antenna whose first seeding block was
       in range, with 3 dB more noise on its seed.
     - low
     - Not fixed; stated as a limit (Pilot estimator, Preamble seed), since
       keeping the first block's seed needs masked writes of a spectrum that
       is still shifted and rotated.
     - not covered
   * - Four zeros in the signaling window mark data symbols 1 to 3 bad, and
       with BAD_RUN of 3 one glitch declares the loss of lock, outside the
       bound that rests on runs of at most two bad marks.
     - low
     - Stated in the interface document; not changed.
     - ``top.gap_signaling_256``
   * - The four-sample test holds only for a signal within about 21 dB of
       the AGC target, the eight-sample test within about 36 dB, although
       the interface stated that every run of four zeros is flagged.
     - low
     - The levels are stated in the FFT and interface documents.
     - not covered
   * - The overwrite rule did not name the half seed job's window.
     - low
     - The sequencer document names it, checked from p - G/8; the RTL
       already did so.
     - not covered

.. list-table:: Second review: placement of a cut detector run
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - A preamble whose useful part began before the restart (u < 0): the
       best window lies on the trailing edge and reads rho too low. Two
       antennas, 35 dB, N = 1024, u = -283: the run is placed 152 samples
       late against E = 127. With u drawn from -N/2 to -1, 17% (0 dB) and
       9.3% (35 dB) of such runs lay outside E.
     - high
     - Fixed in part: rho is also estimated from the fall of the trailing
       edge when the best sample lies in the run's first N/16 samples, and
       the larger estimate is used. On the detector model the trailing cut
       runs outside E fall to 1.3% and 0% with two antennas at N = 1024,
       but stay at up to 15% at N = 256 and 0 dB, 11% with one antenna at
       N = 1024 and 0 dB, and 18% with a null antenna at N = 256.
     - ``unit.detector`` (case ``cuttrail10``); ``make cut-runs``
   * - The clock in which the threshold is read for the placement was not
       stated.
     - low
     - Stated: the threshold is taken with each run sample's metric. The
       RTL was changed to match.
     - ``unit.detector``
   * - The new quantities reused symbols of the detector document.
     - low
     - Renamed.
     - not applicable

.. list-table:: Third review: level step rule
   :header-rows: 1
   :widths: 28 8 36 28

   * - failing case
     - severity
     - fix
     - covered by
   * - A step of one antenna is not seen. N = 512, 64QAM, antenna 0 alone
       steps down by 8 dB in data symbol 1's guard: symbol 1's MRC output
       is scaled by -2.2 dB and 64QAM level 7 lands below its threshold
       under a good mark. An antenna left out of the frame still takes part
       in "every antenna".
     - high
     - Not fixed. A step bit per antenna over the antennas that the frame
       keeps trips clean frames under 1.6 kHz fading in 14% to 67% of
       frames by the review's estimate, so it needs the reference of the
       third finding first.
     - not covered; in the known issues
   * - A step inside data symbol 1's window after the data block is not
       seen (N = 1024, 12 dB down 400 pairs in: symbols 2 and 3 read their
       phase-0 anchors 8 and 4.8 dB high).
     - medium
     - Not fixed.
     - not covered; in the known issues
   * - The reference block lies in the seeding window, one symbol before
       the signaling pilots that matter: a step before the signaling window
       holds needlessly, fading trips twice as often (1 of 6 clean frames
       at N = 1024 and 1.6 kHz by the review's estimate), and a dip inside
       the signaling window that comes back by data symbol 1 is not seen.
     - medium
     - Not fixed.
     - not covered
   * - The rule depends on the attack window: at 2^6 samples or more a
       block holds too few levels and the rule never gives a result.
     - medium
     - Not fixed.
     - not covered
   * - Levels of clipped attack windows in the seeding block bias its mean
       by up to about 5 dB.
     - low
     - Not fixed.
     - not covered
   * - The stated miss rate of a 6 dB step (1 in 6,000) is 1 in 3,000 by
       the review's estimate, and a step of 2 to 4 dB still spoils 64QAM.
     - low
     - Not fixed.
     - not covered
   * - The text leaves open the sign of A, the case of a bad data symbol 4,
       a datapath reset and a comparison still pending at the next
       candidate.
     - low
     - Not fixed.
     - not covered
