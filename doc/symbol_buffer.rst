Symbol buffer
=============

The symbol buffer (``lgn_symbol_buffer``) holds four frequency-domain
symbols for the pass pipeline, one slot per symbol, and a descriptor for
each slot. The FFT writes every output beat into the slot named by its
job, and the bit-reversed output order is undone by the address, so a
read by bin needs no reordering. Two read ports serve the pass pipeline
(port a) and the integer CFO search (port b). The array is one single-port
RAM behind the RAM wrapper.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - use
   * - ``clear_next``
     - in
     - 1
     - datapath clear of the next clock, registered here as ``clear``
   * - ``wr_valid``, ``wr``, ``wr_job``
     - in
     - ``fft_beat_t``, ``fft_job_t``
     - FFT output beat and its job, no ready
   * - ``done_valid``, ``done``
     - in
     - ``fft_done_t``
     - FFT job completion, fills the slot's block exponents
   * - ``report_valid``, ``report``
     - in
     - ``pilot_report_t``
     - pilot report, fills the slot's noise variance and bad flag
   * - ``desc_wr_valid``, ``desc_wr_slot``, ``desc_wr``
     - in
     - ``slot_desc_t``
     - whole descriptor written by the sequencer at allocation
   * - ``desc``
     - out
     - ``slot_desc_t`` x 4
     - all descriptors, registered
   * - ``slot_busy``
     - in
     - 4 bits
     - allocated slots, from the sequencer
   * - ``rd_a_valid``, ``rd_a_ready``, ``rd_a``
     - in, out, in
     - ``symbuf_req_t``
     - port a request (slot, bin)
   * - ``rsp_a_valid``, ``rsp_a``
     - out
     - ``symbuf_rsp_t``
     - port a response, both antennas
   * - ``rd_b_valid``, ``rd_b_ready``, ``rd_b``, ``rsp_b_valid``, ``rsp_b``
     - as port a
     - as port a
     - port b

The buffer reads no register.

Array
-----

The RAM has 4 x N_MAX words. The word at address slot x N_MAX + bin holds
bin ``bin`` of the symbol in slot ``slot`` for both antennas, antenna 0 in
bits 31:0 and antenna 1 in bits 63:32, each a ``cplx_t`` (real part in the
low half). A one-antenna build has 32-bit words and returns zero for
antenna 1. In the default build the array is 4,096 x 64 bits.

An FFT beat is written at ``wr_job.slot`` x N_MAX + ``wr.bin`` into the
half of ``wr.ant`` under the bit mask, so the two antenna blocks of a
symbol fill the two halves of the same words. Only bins below N are
written for a symbol of size N. A bin that was not written in the slot's
current symbol returns whatever the slot held before.

Access order
------------

Every FFT beat is registered before it is written, and each read port
holds one taken request until the RAM serves it, so the RAM's pins and
both ready outputs are driven from registers only. The RAM serves one
access per clock, by fixed priority:

1. the FFT beat presented in the clock before,
2. the read held by port a,
3. the read held by port b.

``rd_a_ready`` is high when port a holds no read, or when no beat was
presented in the clock before, so that its held read is served in this
clock. ``rd_b_ready`` is high when port b holds no read, or when its held
read is served in this clock (no beat presented in the clock before and
no read held by port a). Both are low while ``clear`` is high.

A read served in clock s is answered by ``rsp_*_valid`` in clock s + 2,
with the word as it stood after every write served before clock s. A read
taken in clock t is served in clock t + 1 at the earliest and answered in
clock t + 3, and it waits one clock more for every FFT beat (for port b,
also every port a read) that is served first. Its word therefore includes
every beat presented in or before clock t and may include beats presented
later. Responses of each port come in request order, and the two ports
never answer in the same clock. At full rate port a reads one word per
clock while the FFT is not writing.

Slot descriptors
----------------

Each of the four descriptors is a register of type ``slot_desc_t``, shown
on ``desc``. The sequencer keeps a copy of them for its pass scheduler, so
the update rules below hold for both. Three sources update them:

.. list-table::
   :header-rows: 1

   * - source
     - slot
     - fields written
   * - ``desc_wr_valid``
     - ``desc_wr_slot``
     - every field, from ``desc_wr``
   * - ``done_valid``
     - ``done.slot``
     - ``exponent`` (both antennas), from ``done.exponent``
   * - ``report_valid``
     - ``report.slot``
     - ``noise_var`` (both antennas) and ``bad``, from the report

The updates take effect in the clock after they are presented. When an
allocation write and an exponent or report update name the same slot in
the same clock, the update's own fields take the update's values and every
other field takes the allocation's values. The exponent update and the
report update never share a field, so they combine freely.

Clear and reset
---------------

While ``clear`` is high, beats presented are dropped, no read is taken or
served, no response is given, and the descriptors are set to zero. The
reads held by both ports are dropped, and so is every read served in the
two clocks before, so no response is given after ``clear`` falls to a read
taken before it. A beat presented in the clock before ``clear`` rises is
still written. The array keeps its contents. ``rst_n`` clears the
descriptors, the held reads and the response pipeline in the same way.

Checks
------

The module carries assertions for the following: an FFT write goes only to
a slot whose ``slot_busy`` bit is set, an FFT write names a bin below
N_MAX, a waiting read request stays stable, and the two ports never answer
in one clock.

Verification
------------

The testbench ``tb_symbol_buffer`` keeps a model of the array, the
registered beat, the held reads and the descriptors written from this
section, and drives random FFT writes of both antennas, reads on both ports
and descriptor updates, in four phases: mixed traffic, both ports
requesting on every clock, write bursts at 90% of the clocks, and
descriptor updates that name the same slot in the same clock. It checks
every ready against the priority rule, every response's clock and data,
and every descriptor after every clock, and ends with a clear while reads
are held and in flight. Runs in the simulator with a random start state
passed at two antennas with N_MAX 1024 and 32, and at one antenna with
N_MAX 256 and 64. Each run of 40,000 clocks made 16,826 writes, 17,329
port a reads (4,918 of them taken in a clock in which a beat was
presented), 4,441 port b reads and 617 same-slot descriptor collisions,
and the clear dropped 3 reads.
