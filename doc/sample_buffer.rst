Sample buffer
=============

``lgn_sample_buffer`` keeps the most recent sample pairs of both antennas in a
circular single-port SRAM (``lgn_ram_sp``). It serves three users of the one
port by fixed priority: the write of the incoming pairs, the delayed taps of
the preamble detector, and the burst reads of the FFT and the
cross-correlator. Each RAM word holds two consecutive pairs, so a burst
delivers one sample per clock from half as many reads.

Storage
-------

The depth is D = ``sample_depth(CFG)`` pairs, which is 4 x N_MAX and at least
2,048, and the RAM has D/2 words. Pair n is held in word n[log2(D)-1:1], in
the lower half when n is even and the upper half when it is odd. A word is
2 x ``num_ant`` x (2 IN_W + 6) bits (120 bits in the default build).

.. list-table:: Word layout, from bit 0 upwards
   :header-rows: 1

   * - field
     - bits
   * - re, antenna 0, even pair
     - IN_W
   * - im, antenna 0, even pair
     - IN_W
   * - tag, antenna 0, even pair
     - 6
   * - the same three fields for antenna 1, even pair (two-antenna builds)
     - 2 IN_W + 6
   * - the even pair's fields again for the odd pair
     - ``num_ant`` x (2 IN_W + 6)

Samples are stored with their IN_W bits and sign-extended back to 16 bits on
every output. With one antenna the antenna-1 fields of every output pair are
zero.

Ports
-----

The unit registers its ``clear`` from ``clear_next``, so ``clear`` below is
high in the same clocks as the sequencer's, and no port reaches an output
through it.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and reset
   * - ``rst_early_n``, ``clear_next``
     - in
     - 1
     - the reset synchronizer's stage before ``rst_n``, and the datapath
       clear of the next clock, which load the registered request ready and
       the unit's own ``clear``
   * - ``wr_valid``, ``wr_pair``, ``wr_sidx``
     - in
     - 1, ``pair_t``, 32
     - incoming pair with its gain tags and sample index
   * - ``skew_error``
     - in
     - 1
     - the input pairing's skew error, read by the assertions only
   * - ``log2n``
     - in
     - 4
     - detector search size N = 2^``log2n``, live, 5 to log2(N_MAX)
   * - ``tap_valid``, ``tap_sidx``
     - out
     - 1, 32
     - tap strobe and the index n of its current pair
   * - ``tap_cur``, ``tap_half``, ``tap_full``
     - out
     - ``pair_t``
     - pairs n, n - N/2 and n - N
   * - ``tap_log2n``
     - out
     - 4
     - the size that placed the tap's pairs
   * - ``burst_req_valid``, ``burst_req_ready``, ``burst_req``
     - in, out, in
     - 1, 1, ``burst_req_t``
     - burst request
   * - ``burst_valid``, ``burst_ready``, ``burst``
     - out, in, out
     - 1, 1, ``burst_beat_t``
     - burst beats
   * - ``overrun``
     - out
     - 1
     - pulse, a burst asked for or read an overwritten sample

Writes
------

A pair is taken in a clock where ``wr_valid`` is high and ``clear`` is low.
Pairs must be at least four clocks apart and their indices must be
consecutive, except across a clear and at the first pair after a skew error,
which may jump ahead (assertions check both). A skew error restarts the
pairing after the lost sample at once, while its flush can wait for a
stalled output. The pair is
registered, and in the next clock an even pair is held in a register while an
odd pair is written together with the held even pair. When the even pair is
missing (the first pair after reset or clear is odd), the lower half is
written as zeros.

After a skew error the next pair can skip the odd partner of a held even
pair. That pair is then written alone, with zeros in the upper half of its
word, one clock after the next pair is taken when that pair is even, and
four clocks after it, once the taps of that pair have read the RAM, when it
is odd. The write goes ahead of burst reads and takes one more clock of the
port. Until then a burst read of its word takes it from the register, so
every pair taken can be read back.

Taps
----

Every pair n taken produces one tap, five clocks after the clock in which it
was taken, in sample order. ``log2n`` is sampled in the clock after the pair
is taken, and the tap carries that value as ``tap_log2n``. ``tap_cur`` is
pair n, ``tap_half`` is pair n - N/2 and ``tap_full`` is pair n - N, with N
from ``tap_log2n``. A tap pair is zero when its distance from n is not
less than the number of pairs taken since reset or the last clear, counting
pair n. A tap is dropped when ``clear`` is high in the clock the pair is
taken or in any of the four clocks after it. A tap may still appear in the
first clock of a clear.

Bursts
------

A request asks for 2^``log2len`` samples of antenna ``ant`` from index
``start``, in index order. ``log2len`` must be less than log2(D). The request
is taken when ``burst_req_ready`` is high, which is when no burst is open,
``clear`` is low and the unit is out of reset. ``burst_req_ready`` is a
flip-flop loaded one clock ahead, so the first clock after a reset or a
clear takes a request. The next request is taken in the clock
after the last beat of the previous burst.

Every sample of a request must have been taken by the clock before the
request is accepted. A request that asks for a later sample is a sequencer
fault and fails the assertion ``a_req_written``. The pair taken in the clock
just before the acceptance is read correctly, from the RAM when it completed
a word and from the even-pair register when it did not.

The burst reads each word that holds one of its samples once, (``start`` mod
2 + 2^``log2len`` + 1) / 2 words in all, rounded down. The words go into a
four-word FIFO of the selected antenna's two lanes. For a request accepted
in clock a, a read is issued in every clock from a + 1 on in which a word
is left to read, ``clear`` is low, the port is free of the write and tap
slots of every pair (see Port schedule), and the words held plus a read
issued in the clock before number fewer than four. The word of a read
issued in clock r is held from clock r + 2. The first beat is presented in
the first clock in which three words are held, or in which every word has
been read, none was read in the clock before and at least one is held.
The slots of a pair therefore cannot starve the burst once it has started.
After the first beat has been taken, a beat is presented in every clock in
which a word is held, and a word leaves the FIFO when the beat of its odd
sample or the burst's last beat is taken. The burst gives one beat per
clock while ``burst_ready`` is high. The first beat is presented three to
eight clocks after the request is accepted.

Each beat carries the sample, its tag, ``sidx``, ``ant`` and ``dest`` from the
request, ``first`` on the first beat and ``last`` on the last. A beat once
presented is held until it is taken or a clear ends the burst.

Request arbitration
-------------------

The FFT and the cross-correlator share the request port through
``lgn_burst_arbiter``, which registers one request of each source.
``a_ready`` (FFT) and ``b_ready`` (cross-correlator) are high while the
source's register is empty, and ``burst_req_valid`` and ``burst_req`` are
driven from the two registers, so no path crosses the arbiter in one
clock. A request taken in clock t is presented to the sample buffer from
clock t + 1, and a source can hand over one request every two clocks.
When both registers hold a request, the FFT's is passed on. A request that
was passed on and not taken keeps the port in the following clocks until
it is taken, so a later request of the FFT never overtakes a waiting
request of the cross-correlator. ``clear`` drops both registered requests,
a request taken in the clock of the clear, and the held choice.

Port schedule
-------------

A pair taken in clock t uses the RAM port in clocks t+1 (the write, odd pairs
only), t+2 (the ``tap_half`` read) and t+3 (the ``tap_full`` read). Burst
reads use every other clock. The RAM returns data one clock after a read, and
the tap outputs are registered one clock after that.

At the top input rate of one pair per eight clocks, two pairs take five of
every 16 port clocks. A burst at one beat per clock needs eight reads in the
same 16 clocks, and nine when it starts on an odd index, so the port is busy
for at most 14 of 16 clocks. The slots of one pair block the port for at most
three clocks in a row, which the primed FIFO covers. The lone write of an
even pair after a skew error (see Writes) takes one more clock, once per skew
error. The testbench checks the rate with bursts of 256 to 1024 beats at the
top input rate.

Overrun
-------

Each burst read is checked against the index h of the most recent pair taken
before the clock of the read, and the number F of pairs taken since reset or
the last clear, up to and including h, which saturates at D. With s the
earliest sample of the burst in the word read, the read is an overrun when
(h - s) mod 2^32 is at least F, or when ((h >> 1) - (s >> 1)) mod 2^31 is at
least D/2. The second condition counts the word of an even pair h as gone
although that word is written only when pair h + 1 arrives. The first
condition makes every sample taken before a clear count as gone.

``overrun`` pulses for one clock, two clocks after the first read of a burst
that fails the check, and at most once per burst. The beats still flow, and
the data of an overwritten word is whatever the RAM holds. A request whose
start has already been overwritten is reported by its first read.

Clear and reset
---------------

While ``clear`` is high no pair is taken, no burst read is issued and
``burst_valid`` is low. Clear empties the tap pipeline, the held even pair and
the burst FIFO, ends an open burst without further beats, and restarts the
count F. The RAM contents are kept but count as gone. The index of the next
pair is taken from ``wr_sidx``, so the write position continues. A pair taken
in the clock before a clear is still written and moves h, but it counts as
older than the clear.

Reset does the same and also forgets h. ``burst_req_ready`` is low during
reset.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - name
     - property
   * - ``a_pair_spacing``, ``a_pair_order``, ``a_pair_skew_ahead``
     - pairs at least four clocks apart, with consecutive indices, or an
       index ahead at the first pair after a skew error
   * - ``a_log2n_range``
     - ``log2n`` from 5 to log2(N_MAX) when a tap is formed
   * - ``a_req_written``, ``a_req_length``, ``a_req_ant``
     - a request asks only for samples taken, fewer than D, of a built antenna
   * - ``a_beat_stable``
     - a stalled beat stays presented and unchanged
   * - ``a_req_ready_idle``
     - no request is taken while beats are presented
   * - ``a_fifo_overflow``, ``a_fifo_underflow``, ``a_burst_drained``
     - FIFO bounds, and a burst ends with every word read and used
   * - ``a_port_one_op``
     - the write, lone write and tap slots never overlap
   * - ``a_tap_latency``
     - every pair taken gives a tap five clocks later unless cleared
   * - ``a_overrun_pulse``
     - ``overrun`` lasts one clock

Verification
------------

The unit testbench (``dv/unit/sample_buffer``) keeps a reference copy of every
pair taken and checks every tap, and every beat of every burst, against it.
It writes at one pair per eight clocks and at random slower rates while the
search size changes, runs 24 bursts of 256 to 1024 beats from both antennas
at the top input rate with ``burst_ready`` held high and fails on any gap
between beats, runs short bursts with odd starts under random backpressure,
and runs bursts that end on the pair taken in the clock before the request.
It checks overrun at the depth's edge (the oldest readable word and the one
before it, with writes paused, and a burst of D/2 samples from the oldest
word), on a burst stalled until its words are
overwritten, and on a request for samples taken before a clear, in the first
clock after it. It also clears in mid-burst and resets in mid-traffic. The
test passes with one and two antennas, N_MAX of 256, 512 and 1024, IN_W of
10, 12 and 16, from a random initial state, and under both simulators.
