Memories
========

Every memory of the block is an instance of the single-port RAM wrapper
``lgn_ram_sp``. Arrays of fewer than 4,096 bits are built from flops inside
the wrapper, and arrays of 4,096 bits or more are tiled from the single-port
SRAM macros of the IHP SG13G2 PDK. The smallest macro (64 x 64) holds 4,096
bits in about a quarter of the area of as many flops. Both forms behave the same at the wrapper's ports, and the
simulation runs the macro models, so every test exercises the tiling.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - use
   * - ``clk``
     - in
     - 1
     - clock
   * - ``ce``
     - in
     - 1
     - access enable
   * - ``we``
     - in
     - 1
     - write when high, read when low (with ``ce``)
   * - ``addr``
     - in
     - clog2(WORDS)
     - word address, below WORDS
   * - ``wmask``
     - in
     - WIDTH
     - bit mask, 1 writes that bit
   * - ``wdata``
     - in
     - WIDTH
     - write data
   * - ``rdata``
     - out
     - WIDTH
     - read data

A read with ``ce`` high and ``we`` low returns the word in ``rdata`` after
the next rising edge of ``clk``. ``rdata`` then holds until the next read,
through clocks with ``ce`` low and through writes. A write with ``ce`` and
``we`` high stores the bits of ``wdata`` whose ``wmask`` bit is set, and
leaves the other bits of the word unchanged. Words never written read as
unknown in simulation. The wrapper has no reset, so a memory's contents
survive both resets, and the units track which words are valid.

Macro tiling
------------

Ten macros are used, all with a one-clock read, a bit mask and a column mux
of 2: 64 x 64, 256 x 64, 512 x 64, 1024 x 64, 256 x 32, 512 x 32,
1024 x 32, 256 x 16, 512 x 16 and 1024 x 16 words x bits (cells
``RM_IHPSG13_1P_<words>x<bits>_c2_bm_bist``). Deeper macros are left out,
because their clock-to-output delay at the slow corner (about 9 ns against
7.4 ns at 1,024 words) leaves too little of the 12.5 ns clock for the depth
multiplexer and the logic behind it.

For a memory of WORDS x WIDTH the wrapper chooses one macro type for the
whole array, the one with the smallest total area of
ceil(WIDTH / bits) x ceil(WORDS / words) macros, and among equal areas the one
with fewer macros. The word is padded to whole macros and the unused bits are
never written. The high address bits select a row of macros, only that row is
enabled, and a register of the selected row, updated on every read, chooses
the row whose output drives ``rdata``. A row number with no row behind it,
which only an address past WORDS can give, selects row 0.

.. list-table:: Tiling of the sizes in use
   :header-rows: 1

   * - memory
     - WORDS x WIDTH
     - macros
   * - sample buffer (default build)
     - 2,048 x 120
     - 2 x 2 of 1024 x 64
   * - symbol buffer
     - 4,096 x 64
     - 4 rows of 1024 x 64
   * - channel estimate bank
     - 1,024 x 64
     - one 1024 x 64
   * - pilot memory bank
     - 512 x 64
     - one 512 x 64
   * - FFT delay line
     - 512 x 32
     - one 512 x 32
   * - pilot memory bank (N_MAX = 256)
     - 64 x 64
     - one 64 x 64
   * - preamble seed memory (N_MAX = 256)
     - 128 x 32
     - one 256 x 32

Each macro has its functional port in use. Its BIST port is tied off with
``A_BIST_EN`` low, and ``A_DLY`` is tied high, which the datasheet
recommends. A macro access reads when ``A_REN`` is high and writes when
``A_WEN`` is high, and the wrapper never asserts both, so the macros'
write-through mode is not used. The simulation model of each macro keeps its
output on a write or with ``A_MEN`` low, makes it unknown after an access
with unknown controls, and asserts that ``A_DLY`` is high and the BIST port
is off.

Verification
------------

The RAM testbench drives random reads and writes with random bit masks into
ten sizes at once (64 x 32 and 100 x 40 as flops, 64 x 64, 2,048 x 120,
4,096 x 64, 1,024 x 64, 512 x 64, 512 x 32, 128 x 40 and 1,536 x 96 as
macros, the last two with a macro deeper than the array and with three rows), and compares
every read with a plain array model, bit by bit for the bits written so far,
over 20,000 clocks per size. Addresses near both ends of the array are drawn
more often, so the row boundaries are crossed.
