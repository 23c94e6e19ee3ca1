bhr_jeq_csr
===========

The register block is the APB4 slave of the equalizer. It holds the captured settings, the sticky flags of ``STATUS``, the six event counters and the readouts of the last reported sector, and it forwards ``TAP`` writes to the LMS and reads the live taps back. The register map is given in *Equalizer interface specification*, section *Registers*, and the C header ``sw/include/bhr_jeq_regs.h`` is generated from that table by ``sw/gen_jeq_regs.py``, which ``make lint`` runs with ``--check``.

.. list-table:: Modules
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contents
   * - ``bhr_jeq_csr``
     - APB transfers, the decode, the read-write registers, ``STATUS``, ``CMD``, the readouts and the ``TAP`` window
   * - ``bhr_jeq_csr_counter``
     - One 32-bit saturating counter with a clear

Interface
---------

The APB4 ports are those of the top level (see *Equalizer interface specification*, section *Ports*).

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Meaning
   * - ``take_i``, ``lost_i``
     - in
     - A first beat took a slot, or a first beat was lost
   * - ``live_o``
     - out
     - The captured settings as they are after this cycle's write, and the ``RATIO`` write flag
   * - ``report_valid_i``, ``report_i``
     - in
     - A sector's report from the framing
   * - ``tap_write_o``, ``tap_index_o``, ``tap_value_o``
     - out
     - A completed ``TAP[i]`` write, with the value after the byte strobes
   * - ``tap_wait_i``
     - in
     - The LMS holds four captured tap sets, so a ``TAP`` write must wait
   * - ``taps_i``
     - in
     - The taps as the FIR last used them

Transfers
---------

The address, write flag, data and strobes are copied at every clock edge, also in reset, and the access phase decodes the copies. APB holds them from the setup phase to completion, so only ``psel_i``, ``penable_i`` and ``tap_wait_i`` reach the completion outputs in the cycle of the access. The access phase is gated by the synchronized reset, so ``pready_o`` is low in reset and an access whose setup phase fell in reset completes in its first cycle after it. Every access completes in its first access cycle except a ``TAP`` write while ``tap_wait_i`` is high.

An unmapped word, or a write to ``ID``, a counter or a readout, completes with ``pslverr_o`` and changes nothing, and such a read returns 0. A read of ``CMD`` returns 0 without an error.

Registers
---------

The ten read-write registers from ``CTRL`` to ``DATA_LEN`` are words masked to their fields. A write merges the strobed bytes into the word. ``live_o`` is formed from the words after the write, so a write in the cycle of a first beat is captured by that sector. A completed write to ``RATIO`` sets a flag that the next first beat taking a slot captures and clears, whatever the value written. A lost first beat leaves the flag as it is.

A ``STATUS`` write clears the strobed bits written as 1, and an event in the same cycle sets its bit again. ``LOST`` is set by a lost first beat, the other flags by a report. ``CMD.CLEAR_COUNTS``, strobed, clears every counter, and a counted event in the same cycle is dropped.

Each counter increments in two 16-bit halves, the upper half taking the AND of the lower as its carry, and stops at 2^32 - 1. ``SECTOR_COUNT`` counts both kinds of first beat and ``LOST_COUNT`` the lost ones. The others count the flags of a report and ``CLAMP_COUNT`` its clamp bit.

A report writes the tag, the mark, the sum and the end state into the readout registers and sets ``LAST_TAG.VALID``. A read in the cycle of a report returns the earlier values.

Taps
----

A ``TAP[i]`` write is passed to the LMS in the cycle it completes. Bytes that the strobes leave out take the value a read of the tap returns in that cycle, the tap as the FIR last used it. A read returns the tap in bits 19:0, with the upper bits 0.

Checks
------

The block asserts the APB protocol of its inputs (setup before access, stable transfer while waiting), that only a ``TAP`` write waits, that ``pslverr_o`` comes only with ``pready_o``, that a tap write is never forwarded while the LMS asks to wait, and that the two kinds of first beat never meet. Each counter asserts its increment, its clear, its saturation and that it holds without an event. The increment check starts no attempt at the clock edge that releases the reset, because that edge still finds the counter in reset, whatever its inputs show.
