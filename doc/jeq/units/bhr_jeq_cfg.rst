bhr_jeq_cfg
===========

The configuration unit holds one captured configuration (``jeq_cfg_t``) for each of the sixteen sector slots. A first beat that takes a slot writes the live configuration of the registers into that slot, with the sector's tag in place of the tag field. The units downstream read the configuration of the record they are handling through read ports of their own, so a sector is processed with the values it captured wherever in the block it is.

Interface
---------

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Meaning
   * - ``capture_i``, ``capture_slot_i``, ``capture_tag_i``
     - in
     - A first beat takes the slot, with the sector's tag
   * - ``live_i``
     - in
     - Live configuration of the registers, with the values written in this cycle
   * - ``timing_slot_i``, ``timing_cfg_o``
     - in, out
     - Read port of the timing loop
   * - ``vit_slot_i``, ``vit_cfg_o``
     - in, out
     - Read port of the Viterbi
   * - ``lms_slot_i``, ``lms_cfg_o``
     - in, out
     - Read port of the LMS
   * - ``frame_slot_i``, ``frame_cfg_o``
     - in, out
     - Read port of the framing

Operation
---------

A slot is written in the cycle of the first beat and can be read from the next cycle. The read ports are combinational, a 16-to-1 multiplexer each. The slots hold data only and have no reset: a slot is read only for records of a sector that holds it, and that sector's first beat wrote it. The live values come from the register block's next state, so a register write in the same cycle as the first beat is captured by that sector, and the ``RATIO`` write flag of ``live_i`` tells the timing loop whether to drop the frequency carry.

The unit asserts that the capture is known and that the slot holds what was captured in the cycle after.
