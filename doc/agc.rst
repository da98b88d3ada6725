AGC
===

One ``lgn_agc`` instance runs per antenna. It measures the power of the raw
samples of its antenna over two windows, a short attack window and a long
decay window, and converts each window's mean power to a level in quarter
decibels relative to full scale. A level well above the target, or any
clipped sample, makes the gain step down at once by the whole excess. A level
below the target over the long window makes it step up by at most a few
decibels. Each new gain code is sent to the gain stage with a one-clock
``gain_update`` strobe. After a strobe the detector is blanked while the gain
settles, the measurement restarts, and every later sample is tagged with the
code that was in effect at the converter when it was taken.

The sequencer decides when a step may be taken. No step is taken while
``freeze`` is high, and steps are taken only in clocks where ``step_enable`` is
high. A decision that cannot be taken stays pending and is replaced by the
result of every newer window. At the top level ``freeze`` is the sequencer's
freeze ORed with the preamble detector's ``busy``, so attack and decay steps
alike wait while a detector run is in progress.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and active-low asynchronous reset
   * - ``clear``
     - in
     - 1
     - synchronous datapath clear
   * - ``cfg``
     - in
     - ``agc_cfg_t``
     - configuration, read live
   * - ``sample_valid``
     - in
     - 1
     - a sample of this antenna is presented (one per pair)
   * - ``sample``
     - in
     - ``cplx_t``
     - raw sample, IN_W bits sign-extended in each 16-bit field
   * - ``freeze``
     - in
     - 1
     - no update while high
   * - ``step_enable``
     - in
     - 1
     - updates only while high
   * - ``gain_code``
     - out
     - 6
     - gain code, 1 dB per step, the gain stage adds ``gain_code`` dB
   * - ``gain_update``
     - out
     - 1
     - one-clock strobe with each new ``gain_code``
   * - ``tag``
     - out
     - 6
     - gain code in effect at the converter for the sample presented now
   * - ``blank``
     - out
     - 1
     - the detector ignores taps while high
   * - ``level_valid``
     - out
     - 1
     - one-clock strobe with each new ``level``
   * - ``level``
     - out
     - 8
     - mean power of the last attack window in 0.25 dB below full scale,
       0 to 255
   * - ``peak``
     - out
     - 8
     - power of the strongest sample of the last attack window, in the
       units of ``level``, given with it

Every output is driven from a flip-flop except ``tag``, which is valid in the
clock of ``sample_valid``. The update is decided one clock before its strobe
leaves, so ``freeze``, ``step_enable`` and ``clear`` act on the strobe of the
following clock. ``level`` is the AGC's own attack-window measurement, which
the lock supervisor compares against its power floor, as it compares
``peak`` for its tail check.
Samples must be at least four clocks apart (an assertion checks it), and at
most one per eight clocks is the normal rate. At the top level ``sample_valid``
of a pair is high in the clock in which the input pairing presents it, the
second clock after the clock of the input transfer that completes the pair,
and every timing of this section counts from that clock. A sample presented
in the clock of an update (the ``gain_update`` clock) is not one of the
samples after the update, so it counts neither for ``delay`` nor for
``settle``.

Configuration
-------------

The unit reads the ``agc`` field of the register configuration, of type
``agc_cfg_t``. Every field is read live, except the window lengths, which
are taken at the first sample of each window, and ``target``,
``attack_step`` and ``decay_step``, which are registered and act from the
clock after they change.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - unit
     - reset
     - meaning
   * - ``target``
     - 8
     - 0.25 dB
     - 64 (-16 dBFS)
     - target mean power, below full scale
   * - ``clip_level``
     - 8
     - 2^(IN_W-8) LSB
     - 120
     - a sample with abs(I) or abs(Q) at or above ``clip_level`` x
       2^(IN_W-8) is clipped. 0 turns clip detection off
   * - ``attack_step``
     - 4
     - dB
     - 6
     - smallest step down after a window with a clipped sample
   * - ``decay_step``
     - 4
     - dB
     - 1
     - largest step up. 0 turns the decay off
   * - ``window_log2``
     - 8
     - log2 samples
     - 0x84
     - bits 3:0 give the attack window, bits 7:4 the decay window
   * - ``settle``
     - 12
     - samples
     - 16
     - samples blanked and left out of the measurement after an update
   * - ``delay``
     - 4
     - samples
     - 4
     - samples after the strobe that the gain stage still takes at the old
       code
   * - ``init_gain``
     - 6
     - code
     - 32
     - code loaded by the first update after reset

Full scale (0 dBFS) is a mean power of 2^(2 IN_W - 2) per sample, which is
the power of a complex tone whose I and Q peaks reach the most negative code.

Power measurement
-----------------

Only the low IN_W bits of each field are used. The power of a sample is
p = re^2 + im^2 (2 IN_W bits, unsigned). A measured sample is added to both
windows. A window of 2^w samples closes on its last sample, and its sum S and
a clip flag (any clipped sample in the window) are passed on. The window
length w is taken from ``cfg`` at the first sample of each window. The sum is
held exactly in 2 IN_W + 15 bits, split into two halves with a registered
carry so that no adder is wider than about 24 bits at IN_W = 16.

The level L of a window, in quarter decibels relative to full scale, is
computed without a divide:

- e is the position of the most significant one of S (e = 0 when S is 0 or 1).
- m is the 5-bit field of S just below that one, bits e-1 down to e-5, with
  zeros below bit 0.
- The log2 of the mean power relative to full scale, with 8 fraction bits, is
  lambda = 256 (e - w - (2 IN_W - 2)) + T[m], where
  T[m] = round(256 log2(1 + m/32)). The table holds 0, 11, 22, 33, 44, 54,
  63, 73, 82, 92, 100, 109, 118, 126, 134, 142, 150, 157, 165, 172, 179, 186,
  193, 200, 207, 213, 220, 226, 232, 238, 244 and 250.
- L = floor((3083 lambda + 32768) / 2^16). The factor 3083 / 2^16 stands for
  4 x 10 log10(2) / 256.

Truncating the mantissa makes the level read up to 0.14 dB low before it is
rounded to the nearest quarter decibel. The measurement pipeline takes eight clocks from the clock of the window's last
sample to the decision.

Decisions
---------

Let E = L + ``target`` be the excess over the target in quarter decibels and
R(x) = floor((x + 2) / 4) its value rounded to whole decibels. The two margins
give a dead band from 1.5 dB below the target to 3 dB above it. The attack
margin is the wider one because a short window of a noise-like signal
fluctuates by about a decibel.

At the end of an attack window the step down is:

- ``max(attack_step, R(E))`` if any sample of the window was clipped,
- R(E) if E > 12 (3 dB),
- zero otherwise.

The new code is max(code - step, 0). At the end of a decay window the step up
is ``min(decay_step, R(-E))`` when -E > 6 (1.5 dB) and no sample of the
window was clipped, and zero otherwise. The new code is min(code + step, 63).
A window gives a result only when its new code differs from the current code.

The result is pending from the ninth clock after the clock of the window's
last sample. One result is held at a time, by these rules, applied in this
order when both windows close together:

1. An attack window with a result replaces the pending result. An attack
   window without one drops a pending attack result.
2. A decay window replaces the pending result with its own, or drops it when
   it has none, unless an attack result is pending.

Update
------

An update is decided in every clock where a result or the initial load is
pending, ``step_enable`` is high, ``freeze`` and ``clear`` are low, no strobe
is being presented, and the previous update has reached the tag (see below).
In the next clock, the update clock, ``gain_update`` is high and
``gain_code`` shows the new code, which it keeps until the next update. The
initial load takes precedence over a result and loads ``init_gain``. Every
update discards the pending result, the open windows and the measurements
still in the pipeline, in the clock of its decision and in the update clock.

After reset the code and the tag are 0, and the initial load is pending, so
the first update loads ``init_gain``. The strobe is low in reset, and the
earliest update clock is the second clock after reset ends. The gain stage is
taken to run at code 0 until then.

Tag and blanking
----------------

A sample presented in the clock of an update was taken at the old code. Of
the samples after the update, the first ``delay`` carry the old code in
``tag`` and the following ones carry the new code. ``delay`` is taken in the
update clock. A new update waits until the new code has reached the tag, so
at most one change is in flight.

``blank`` rises in the clock after an update and falls in the clock after the
(``settle`` + 1)-th sample that follows it. It is not raised when ``settle``
is 0. With the sample buffer's tap latency of five clocks, the taps of the
first ``settle`` samples after the update are presented while ``blank`` is
high, and the tap of the next sample is not.

A sample is measured only when it carries the new code and lies outside the
settle time, so the first max(``settle``, ``delay``) samples after an update
are skipped and the windows restart on the next one.

Level output
------------

Each attack window that closes outside an update gives one ``level_valid``
strobe, in the clock after the one in which its result reaches the decision
logic, which is the ninth clock after the clock of the window's last
sample. A window whose measurement an update or a clear discards (see
Update and Clear) gives no strobe. ``level`` is -L of that window, limited to 0 to 255, so it reads 0 at
or above full scale and 255 (63.75 dB below full scale) for a silent input.
``peak`` is -L computed as above with S the largest sample power p of the
same window and w = 0, limited to 0 to 255 in the same way. It is therefore
the smallest of the values that the window's samples would give as windows
of one sample each, and it exceeds a value exactly when every sample's own
value does.
At the reset configuration a level arrives every 16 measured samples. No level
is given for samples that are not measured (settle time, tag delay and
clear).

Clear
-----

While ``clear`` is high no update is decided and no sample is measured. Clear
discards the pending result, the open windows and the measurement pipeline,
and makes the initial load pending again, so the first update after a
datapath reset loads ``init_gain`` as after the hardware reset. The code, the
tag tracking and the blanking continue through a clear because the gain stage
outside the block is not cleared.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - name
     - property
   * - ``a_no_update_frozen``
     - ``freeze`` high implies ``gain_update`` low in the next clock
   * - ``a_update_enabled``
     - ``step_enable`` low or ``clear`` high implies ``gain_update`` low in
       the next clock
   * - ``a_code_held``
     - ``gain_code`` changes only in an update clock
   * - ``a_one_change_in_flight``
     - no update while the previous code has not reached the tag
   * - ``a_blank_after_update``
     - ``blank`` is high in the clock after an update when ``settle`` is not 0
   * - ``a_sample_spacing``
     - samples at least four clocks apart
   * - ``a_peak_with_level``
     - the peak of an attack window is converted in step with its level
   * - ``a_window_closed``, ``a_sum_fits``
     - no power arrives while a window sum is closing, and no carry is left in
       a closed sum

Verification
------------

The unit testbench (``dv/unit/agc``) closes the loop through a model of the
gain stage and the converter, which applies each code ``delay`` samples after
its strobe to a complex Gaussian source and saturates to IN_W bits. A
reference model written from this section runs beside the design and compares
``gain_update``, ``gain_code``, ``blank``, ``tag``, ``level_valid``,
``level`` and ``peak`` in every clock. The tag
is also checked against the code the gain stage model really used. The
directed phases are acquisition from -40 dBFS, a +20 dB and a -20 dB step
(settled within 2 dB of the target), clipping (first step at least
``attack_step``, and a +40 dB step taken to within 3 dB in 272 samples, the
shortest preamble), freeze held across a pending decision (no update, then the
update in the clock after freeze falls), single-clock ``step_enable`` pulses,
blanking length and tag delay over settle 0 to 40 and delay 0 to 15, clear in
mid-window, and reset in mid-traffic with no strobe during it and an update
in the second clock after it. A random phase varies every field, the sample spacing, ``freeze``,
``step_enable`` and ``clear``. The test passes at IN_W = 10, 12 and 16, from a
random initial state, and under both simulators.
