Equalizer design
================

bhr_jeq is one clock domain and one pipeline that never stalls. The intake writes every beat into two raw sample windows. The timing unit places one group of four symbol instants per cycle at most, whenever both windows hold every sample the group needs, and idle cycles travel down the pipeline as bubbles. Everything after the timing unit is defined in groups, not cycles, so idle cycles and output stalls change no value.

::

   s_axis --> intake --> raw windows ----------------+
                |  sectors                           v
                +------> timing --> place --> interp x2 --> fir --> vit --> frame --> m_axis
                          ^  ^                        |  ^    |      |       |  |
                          |  +---- y (acq, zps) ------+  |    |      |       |  +--> report --> csr <--> APB
                          +-------- decisions -------------------------------+  |
                          +-------- mark ---------------------------------------+
                                                      lms <----- errors ---------+
                                                       | coefficients --> fir

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - ``bhr_jeq_intake``
     - stream intake, slot request, lost sectors, two raw windows of 128 samples, the queue of sectors in the windows
   * - ``bhr_jeq_timing``
     - NCO, placement, zero-phase start, preamble-table and Mueller-Mueller phase detectors, loop filter, error queues with their delays, clamp, frequency carry
   * - ``bhr_jeq_interp``
     - one reader's eight-tap interpolation of four instants a group, from the window, with the constant table of ``bhr_jeq_interp_pkg``
   * - ``bhr_jeq_fir``
     - the joint 20-tap FIR, full-precision and 8-bit outputs
   * - ``bhr_jeq_vit``
     - four-step branch costs and pair minima, the one-add four-way ACS on modulo metrics, register exchange, ideal values, the aligned delay of y and o, the flush of a sector's last four groups
   * - ``bhr_jeq_lms``
     - tap registers, pending APB writes and the four-entry queue of tap sets captured at first beats, the error queue, the history of u, gradients and updates at their delay, coefficient rounding
   * - ``bhr_jeq_frame``
     - sync search, data range, errors and SSE, lane alignment, output FIFO and closing records, slot allocation, reports
   * - ``bhr_jeq_cfg``
     - the sixteen captured sector configurations, one per slot, with a read port for each unit
   * - ``bhr_jeq_csr``
     - APB4 registers, counters, sticky flags and readouts

Streams between units
---------------------

Every stream carries a ``jeq_hdr_t`` header. A record is either a group (``last`` low) or the end record of a sector (``last`` high, ``index`` the sector's group count), which follows the sector's last group. Records of a stream are in order, at most one a cycle, and a unit passes every record on exactly once. The end record carries the timing state of its sector (``jeq_end_t``) down to the frame, which reports it. A sector without groups is an end record alone.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Content
   * - intake
     - timing
     - the oldest sector of the windows (``jeq_sector_t``) and its valid, popped by the timing unit after that sector's end record
   * - intake
     - interp
     - the raw window of its reader
   * - intake
     - frame, cfg, csr
     - a first beat that takes a slot (with its tag), a lost first beat
   * - frame
     - intake
     - a slot is free, and the slot the next sector takes
   * - timing
     - interp
     - header, the four instants of each reader (``jeq_instant_t``), end state
   * - interp
     - fir, lms
     - header, four u of each reader, end state
   * - fir
     - vit, timing
     - header, four y and four o, end state
   * - lms
     - fir
     - twenty coefficients, valid for the group that enters the FIR's multiply stage in the next cycle
   * - vit
     - frame, timing
     - ``jeq_decision_t`` of each group, decided or flushed, then the end record
   * - frame
     - timing
     - the group in which the sync mark ended, with its slot
   * - frame
     - lms
     - ``jeq_lms_err_t`` of each decided group: errors and the data lanes
   * - frame
     - csr
     - ``jeq_report_t`` of each sector, at its end record
   * - lms
     - csr
     - the taps as the FIR last used them
   * - csr
     - lms
     - an APB tap write (index and value), and the LMS's wait while four captured sets are queued
   * - intake
     - lms
     - a first beat that takes a slot, which captures the pending tap writes
   * - csr
     - cfg
     - the live configuration, captured into the slot of each first beat

Delays
------

The loop and LMS delays are counted in groups. A result of group g waits in a queue until the unit that applies it handles group g + D (or g + D_acq, g + D_lms) of the same sector, and results still queued at a sector's end are dropped. A group is placed at most once a cycle, so a delay of D groups covers any path of up to D cycles. The tracking error of group g needs group g + 4 for its decisions, so every cycle from placement to the Viterbi's output and from there to the NCO counts against D - 4 = 20 cycles. Each queue asserts that its result has arrived by the time it is applied.

.. list-table::
   :header-rows: 1

   * - Path
     - Budget in cycles
   * - placement, interpolation, FIR, branch costs, ACS, Viterbi output
     - 14
   * - tracking phase error into the NCO
     - 6 (with D - 4 = 20 in all)
   * - placement to acquisition phase error into the NCO
     - 14 (D_acq)
   * - placement of group 7 to the jump, before group 27 is placed
     - 20
   * - Viterbi output of group g to the taps of group g + D_lms
     - within D_lms

The LMS keeps the error records of its groups, not their updates, and forms each group's gradient just before the update is due, so that the queue holds 52 bits a group instead of twenty gradients.
