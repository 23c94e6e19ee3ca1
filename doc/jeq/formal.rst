Equalizer formal proofs
=======================

Four properties of the equalizer are proved with SymbiYosys, beside the Viterbi metric proof of ``formal/jeq_vit.sby``. Each proof has a harness in ``formal/`` that instantiates the units, constrains only what their neighbours guarantee, and states the properties as immediate assertions for the prover and as concurrent assertions for the simulator. ``make formal`` runs every task below and then the harness testbenches, which drive the same harnesses at full size with random stimulus.

What is proved
--------------

.. list-table::
   :header-rows: 1
   :widths: 18 40 20 22

   * - Task
     - Property
     - Size
     - Kind
   * - ``jeq_timing_prove``
     - Every placed group moves the base by 4 to 5 samples, the jump group excepted, and the frequency term of every group, of the lead register and of the end record lies within 0 to 2^22
     - full
     - induction, depth 1
   * - ``jeq_window_window32_bmc``
     - Every tap that a placement record addresses at or after its sector's start holds the raw sample the timing unit means, so it was written and not overwritten
     - window of 32 samples, reader delays up to 3
     - bounded, depth 10
   * - ``jeq_frame_stall_bmc``
     - Every output beat belongs to the oldest sector without its last beat, every beat but the last has four symbols and no flag, the output holds while stalled, a sector without a flag delivers exactly its programmed symbol count (at most that count with a flag), and the data queue holds at most one beat while the output has been ready in every cycle since it was last empty
     - reduced (see below)
     - bounded, depth 17
   * - ``jeq_frame_ready_bmc``
     - The same, and with the output always ready no sector has ``OVERFLOW``
     - reduced (see below)
     - bounded, depth 17

The cover tasks ``jeq_timing_cover`` (depth 12) and ``jeq_frame_stall_cover`` (depth 16) reach both ends of the advance and frequency clamps, and a sector of each kind (full length, truncated, without its mark, with an overflow), so that none of the properties holds for want of a reachable case.

Timing clamp
~~~~~~~~~~~~

``bhr_jeq_timing_check`` drives the timing unit alone. The phase detectors and the zero-phase start are cut out, so the applied errors and the jump are free in every cycle, and so are the configuration, the intake's queue and the marks. The proof therefore covers every error sequence and every setting of ``RATIO`` and the loop gains. The frequency carry and the last frequency term are asserted too, because the first group of a sector takes its term from them.

Raw windows
~~~~~~~~~~~

``bhr_jeq_window_check`` connects the intake to the timing harness. Every kept sample is written with its own number, the low byte in reader 1 and the high byte in reader 2, and the harness keeps the number of each sector's first sample. In the cycle of each placement record (the cycle in which the interpolators read the window), every tap that is not a leading zero must read the number of the sector's first sample plus the tap's raw index. The proof replaces ``WINDOW_DEPTH`` by 32 and the window address by 5 bits in a copy of the package, and limits both reader delays to 3. A bounded proof of this depth cannot fill the window through a slow drift of the loop, so the harness testbench runs the full window with delays up to 63 and reports the taps read from the older half of the window.

Framing
~~~~~~~

``bhr_jeq_frame_check`` drives the frame with a free Viterbi record stream under the stream's rules: the sectors come in the order their first beats took slots, from the cycle after the first beat, each as its groups in order and its end record, with undecided groups only at the end. Each slot's configuration is held from its first beat, as the configuration store does, and carries the slot number as its tag, so that the output tag names the sector. The proof reduces the following, in a copy of the package and in the harness:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Item
     - Full size
     - Proof
   * - Slots
     - 16
     - 4
   * - Output FIFO
     - 66 beats
     - 1 beat, 4 with the output always ready
   * - Shortest acquisition ``ACQ_MIN``
     - 28 groups
     - 2 groups
   * - Data length and search window
     - up to 40,960 and 1,023
     - up to 16
   * - Sync mark
     - programmed
     - 8 bits, no tolerance, pattern 0xb4
   * - Soft values, symbols and end state
     - free
     - 0

The FIFO of the ready task keeps four beats because the FIFO counts as full while its last beat leaves, so a FIFO of one beat overflows under a group a cycle even when the output is always ready. A FIFO of one beat never holds two, so only the ready task gives the bound on the data queue's level, which the harness reads inside the unit. The counts proved do not depend on the symbol values, and the simulation harness runs the full sizes with free values, programmed marks and output stalls of up to 3,000 cycles.

Known limits
------------

The window and framing proofs are bounded, so a failure that needs more cycles than their depth is not excluded by them. Longer runs are covered only by the harness testbenches, ``formal_jeq_window`` and ``formal_jeq_frame``, each 200,000 cycles.
