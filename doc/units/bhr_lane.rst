bhr_lane
========

A lane runs one slot at a time. A slot holds four jobs of 64 trellis steps each: the forward acquisition FA, the forward recursion F, the backward acquisition BA and the backward recursion B. Every job has its own branch metric unit and its own recursion engine, and each advances one radix-2 step per cycle. FA and BA step together, and F and B step together one cycle later. F writes the forward metrics of its window into the alpha buffer. B reads them back in reverse order and hands alpha, beta and the branch costs of every bit to the LLR former, which returns one ``bhr_llr_t`` per cycle, bit 63 first. The block has two lanes, and the ingress gives them alternate positions.

The unit is ``bhr_lane`` with three submodules besides its BMUs, and ``bhr_lane`` itself only connects them. ``bhr_lane_ctrl`` holds the step control (the slot timetable, the BMU parities, the delayed F and B records and the step counters of the engines) and the alpha buffer. ``bhr_lane_acs`` is one recursion engine and is instantiated four times. ``bhr_lane_llr`` is the LLR former. The alpha buffer is a ``bhr_ram_1r1w`` of 64 words of 16 metrics (256 bits), which the wrapper places as four register-file macros of 64 bits each. The four ``bhr_bmu`` instances are built with all 32 patterns. The file list is ``rtl/bhr_lane.f``.

Interface
---------

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Meaning
   * - ``slot_start_i``, ``slot_i``
     - in
     - One-cycle pulse that starts a slot, with its jobs. Slots of a lane are at least 64 cycles apart
   * - ``rec_i[stream]``
     - in
     - Record of step c of every stream in cycle T + 12 + c, for c = 0 to 63 (T is the cycle of ``slot_start_i``)
   * - ``snap_i[parity]``
     - in
     - Detector snapshots, read by the BMUs and for the output scale SO
   * - ``win_valid_o``, ``win_o``
     - out
     - Window descriptor of the B job, once per slot, ``empty`` set when B is not valid
   * - ``llr_valid_o``, ``llr_idx_o``, ``llr_o``
     - out
     - B results, index 63 down to 0 on 64 consecutive cycles, including the padding bits of a short window

Slot timing
-----------

Every slot follows one fixed timetable, whatever its jobs. Nothing inside a slot stalls. The table counts cycles from the slot start T. S is the cycle of the first acquisition step, ``REC_LAT`` + ``BMU_LAT`` + 1, which is 21 with the present branch metric unit. F and B run ``CHAIN_LAG`` (1) cycle behind FA and BA.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cycle
     - Event
   * - T
     - Jobs latched, SO of the B job latched from ``snap_i[b_parity]``
   * - T + 12 + c
     - Record of step c arrives for every stream and enters the FA and BA units, whose parities switch at T + 12. The F and B records are registered first and enter their units at T + 13 + c, where their parities switch at T + 13.
   * - T + S + c
     - Step c of FA and BA
   * - T + S
     - F and B copy the held end states of FA and BA, or zero
   * - T + S + 1 + c
     - Step c of F and B. F writes alpha[c] for c up to 62, and B reads alpha[62 - c] for c up to 62
   * - T + S + 10
     - ``win_valid_o`` high (``WIN_LEAD``, 31)
   * - T + S + 11 + c
     - ``llr_valid_o`` high with index 63 - c
   * - T + S + 64
     - End states of FA and BA valid, and held until the next slot copies them

The last LLR of a window (index 0) leaves at T + S + 74, which is T + 95. With input and output at full rate the merge frees the window buffer 32 cycles after index 0 arrives, at T + 127, and the ingress can start a slot two cycles later, at T + 129. The slot that needs the buffer again is three slots of the lane later and starts at T + 192, so the loop has 63 cycles to spare. Every cycle added to ``BMU_LAT`` or to the lane's own pipeline takes one of them. *bhr_merge*, section *Buffer credits*, gives the rule that checks this.

The descriptor comes exactly one cycle before index 63 of its window. At back-to-back slots that is the cycle in which index 0 of the previous window leaves, so the merge must take the descriptor and that last LLR in one cycle. An empty descriptor is sent at the same offset and no LLRs follow it.

Recursion engines
-----------------

An engine first registers the 32 branch costs from its BMU together with the 16 differences of the two costs that enter each state. For the forward direction these are gamma({1, s}) - gamma({0, s}), and for the backward direction gamma({s, 1}) - gamma({s, 0}). In the step cycle each state forms both sums (metric plus cost) and, in parallel, the decision sum (metric one minus metric zero plus the cost difference). The sign bit of the decision sum, taken modulo 2^16, selects the smaller candidate, and a tie takes the candidate whose new bit is 0. The loop is therefore one three-input add, one select and the start and hold multiplexers.

At step 0 an engine steps from the start metrics given below instead of its register. FA and BA start from equal metrics, where the step reduces to the cheaper of the two branch costs into each state. F and B are chained engines with a start register of their own. In the cycle of step 0 of FA and BA, which is the last cycle in which the acquisitions still hold their end states, each chained engine copies the end state of its acquisition, or zero, into that register, and its step 0 follows one cycle later from the copy. The copy is the only point where an engine reads another, and it is a plain register transfer, so every path that ends in a metric register runs through that engine's own ACS and its start select alone. Each engine has its own registered step-0 flag, so the flag that drives the start select of one engine has 256 loads rather than the 1,024 of all four.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Engine
     - Metrics entering step 0
   * - FA, BA
     - All zero
   * - F
     - End state of FA in the lane's previous slot when ``f_from_acq``, else all zero
   * - B
     - End state of BA in the lane's previous slot when ``b_from_acq``, else all zero

An engine steps only while its job is valid and otherwise holds its register. The hold keeps the acquisition end states for any time between slots, until the next slot copies them. The hold is local to each engine. No enable reaches the BMUs, the alpha buffer or the LLR former.

Because F and B step one cycle later than the acquisitions, their branch metric units finish with the snapshot one cycle later too. ``SLOT_SPAN``, the age at which the ingress takes a slot as finished with its snapshot, includes ``CHAIN_LAG`` for this reason.

Alpha buffer
------------

F writes alpha[k], the metrics entering step k, at step k. Entry k holds alpha[k] in one direction and entry 63 - k in the other, and the direction flips with every slot that runs an F job. B reads the window that the previous F job wrote, so it reads in that job's direction and finds alpha[62 - c] in the entry that the current F job writes at step c + 1. B reads it at step c, one cycle ahead of that write and one cycle ahead of its own use.

alpha[63] is never written to the RAM. F stores it in a register at step 63, and B takes it from there at step 0. At back-to-back slots the RAM entry of alpha[63] would otherwise be written in the last cycle of one slot and needed in the first cycle of the next, which leaves no legal read cycle. With this rule a read and a write of one entry never fall in the same cycle, and every read falls after the write it needs.

LLR former
----------

The former is a pipeline of ten register stages (``LLR_LAT``) with at most one add or one short product per stage. It carries the bit index and the B record fields (``y``, ``erase``, ``known``, ``gap``) along with the data.

.. list-table::
   :header-rows: 1
   :widths: 10 55 35

   * - Stage
     - Operation
     - Result width
   * - 1
     - Capture alpha (from the RAM or the alpha[63] register), beta entering the B step, the 32 costs and a_s
     - 16-bit metrics, 13-bit costs
   * - 2
     - alpha' = alpha - alpha(0) and beta' = beta - beta(0), modulo 2^16, read as signed
     - 16 bits signed
   * - 3
     - M(p) = alpha'(p[4:1]) + gamma(p) + beta'(p[3:0])
     - 18 bits signed
   * - 4
     - Minimum of four for each quarter, separately over p[0] = 0 and p[0] = 1
     - 18 bits signed
   * - 5
     - Minimum of the four quarter minima
     - 18 bits signed
   * - 6
     - APP = min1 - min0, ext = APP - a_s and abs(APP), side by side. ext is limited to +-32767 and abs(APP) to 65535
     - 16 bits signed, 16 bits
   * - 7
     - ext and abs(APP) times each two bits of SO, four products each
     - 18 bits
   * - 8
     - Sum of the two products of each half of SO
     - 20 bits
   * - 9
     - Sum of the two halves plus 512, shifted right by 10
     - 15 and 14 bits
   * - 10
     - Clamp the LLR to -31 to +31 and the magnitude to 63, merge the record fields
     - ``bhr_llr_t``

Each minimum of four is formed with all six comparisons in parallel and one select. The hard decision is the sign of APP. The limits of stage 6 change no result: for any SO of 1 or more, an ext beyond 32767 in size already gives an LLR of +-31, and an abs(APP) beyond 65535 a magnitude of 63, and with SO = 0 both results are 0 either way. The limits keep the multiplies of stage 7 at 16 bits.

SO belongs to the window. The lane latches it at the slot start, and the former moves it into the scaling stage when index 63 of a window enters stage 6. The next slot can latch a new SO while the previous window still drains, and the window keeps its own value.

Step control
------------

``bhr_lane_ctrl`` runs the timetable above and hands each submodule its signals. It holds every register of the lane outside the BMUs, the engines and the LLR former, so its outputs to them are those of the lane before the split, cycle for cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``slot_start_i``, ``slot_i``
     - in
     - Slot pulse and jobs, as at the lane
   * - ``so_i[parity]``
     - in
     - Output scale SO of each detector snapshot
   * - ``f_rec_i``, ``b_rec_i``
     - in
     - Records of the F and B streams
   * - ``f_rec_o``, ``b_rec_o``
     - out
     - The same records one cycle later, for the F and B units
   * - ``parity_o[stream]``
     - out
     - Snapshot parity of each BMU
   * - ``start_o``, ``run_o``, ``load_o``
     - out
     - Step-0 flag, run flag and copy strobe of each engine
   * - ``f_chain_o``, ``b_chain_o``
     - out
     - F and B start from the end state of their acquisition
   * - ``alpha_i``
     - in
     - Metrics entering the F step, written to the alpha buffer
   * - ``apri_i``
     - in
     - A-priori term of the B unit
   * - ``alpha_o``, ``apri_o``, ``so_o``, ``idx_o``
     - out
     - Alpha of the B step (from the RAM, or the alpha[63] register at step 0), the a-priori term one cycle later, the SO of the window and the bit index 63 - c
   * - ``y_o``, ``erase_o``, ``known_o``, ``gap_o``
     - out
     - B record fields delayed to the B step
   * - ``win_valid_o``, ``win_o``
     - out
     - Window descriptor, as at the lane

Control state and reset
-----------------------

The control state is reset by ``rst_ni``: the latched jobs, the slot lead-in counter, the BMU parities, the two step counters, the engine run flags, the step-0 flags, the copy strobes, the start selects, the alpha directions, the LLR valid pipeline and ``win_valid_o``. The metric registers, the start registers of F and B, the delayed F and B records, the cost registers, the alpha register, the latched SO and the LLR data stages are datapath and have no reset. Nothing depends on their value before the first slot that uses them.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - Assertion
     - Module
     - Checks
   * - ``LeadFits_A``, ``WinLead_A``, ``ChainLag_A``
     - ``bhr_lane_ctrl``
     - Elaboration checks that the lead-in ends inside a slot, that the descriptor cycle equals ``WIN_LEAD``, on which the merge's credit check relies, and that F and B lag by one register
   * - ``SlotSpacing_A``
     - ``bhr_lane_ctrl``
     - Slots of the lane start at least 64 cycles apart
   * - ``SlotKnown_A``, ``SlotStartKnown_A``, ``ScaleKnown_A``
     - ``bhr_lane_ctrl``
     - The slot pulse is known, and the jobs and the SO of a B job are known at a slot start
   * - ``WindowEmpty_A``
     - ``bhr_lane_ctrl``
     - The descriptor is empty exactly when B is not valid
   * - ``ForwardStart_A``, ``BackwardStart_A``
     - ``bhr_lane_ctrl``
     - ``f_from_acq`` and ``b_from_acq`` come only with their job and after a slot that ran FA or BA
   * - ``AlphaSource_A``
     - ``bhr_lane_ctrl``
     - A valid B job follows a slot that ran F
   * - ``AlphaCollision_A``
     - ``bhr_lane_ctrl``
     - No read and write of one alpha entry in one cycle
   * - ``AlphaReadOrder_A``, ``AlphaLastOrder_A``
     - ``bhr_lane_ctrl``
     - Every alpha read, and the alpha[63] register, holds the window of the previous F job: written before the read and not yet overwritten
   * - ``WinValidKnown_A``, ``WinKnown_A``
     - ``bhr_lane_ctrl``
     - The descriptor is known outside reset
   * - ``LoadBeforeStart_A``, ``LoadKnown_A``, ``ChainBuilt_A``
     - ``bhr_lane_acs``
     - A chained engine steps from its start register only after a copy in the cycle before, and only a chained engine is asked to copy another's metrics
   * - ``MetricSpread_A``
     - ``bhr_lane_acs``
     - The spread of every engine's metrics stays below 2^15
   * - ``MetricKnown_A``, ``RunKnown_A``
     - ``bhr_lane_acs``
     - Engine metrics and run flags are known once the engine has run
   * - ``LlrValidKnown_A``
     - ``bhr_lane``
     - The LLR valid is known outside reset
   * - ``WinLeadsLlr_A``, ``LlrFirst_A``
     - ``bhr_lane``
     - A non-empty descriptor is followed in the next cycle by index 63, and index 63 always follows one
   * - ``LlrOrder_A``
     - ``bhr_lane``
     - Indices run 63 down to 0 on consecutive cycles
   * - ``InputKnown_A``, ``OutputKnown_A``, ``LlrRange_A``
     - ``bhr_lane_llr``
     - The former takes and gives known values while valid, and no LLR is -32
   * - ``ExtLimit_A``, ``MagLimit_A``
     - ``bhr_lane_llr``
     - Elaboration checks that the limits of stage 6 lie beyond the points where the outputs saturate

Cover points record back-to-back slots with a B job, F and B starting from an acquisition, and an alpha read in a cycle with a write.

Synthesis
---------

The table gives the figures of the two lanes in the whole design (``make synth``, 600 MHz, ASAP7 RVT cells at the slow corner, before layout, after 25 ps of clock uncertainty). The lane figure includes its four BMUs, whose own figures are in *Branch metric unit*.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells (both lanes)
     - Worst slack in the synthesis report
   * - Lane with its BMUs
     - 707,278
     - +24.7 ps (a BMU square)
   * - Recursion engines (eight)
     - 38,004
     - +42.8 ps (start select of F to its metric register)
   * - LLR formers (two)
     - 19,814
     - +40.1 ps (minima to ext)
   * - Step control and alpha buffers (two)
     - 3,962 and 8 macros
     - +781.9 ps

In the whole design the synthesizer builds the engines and the LLR former to the period that the BMU multiplies reach. Synthesized alone with 16-bit metrics (``make synth TOP=... SYNTH_UNITS=``) they leave about 1 ns of the period unused: a plain forward engine reaches 581 ps and a chained backward one 710 ps by the layout estimate, the LLR former 519 ps and the step control 655 ps. In the timing report, after the clock uncertainty, their worst slacks are +535.4 ps, +471.2 ps, +1,033.5 ps and +660.3 ps, and the step control maps the 256-bit alpha words onto four macros.

Layout
------

The lane is laid out in its submodules, each as a unit of its own with its four macros where it has them: ``bhr_lane_ctrl``, the four kinds of recursion engine, the LLR former and the BMU at 16 of its 32 pattern units. ``bhr_lane`` adds only wires between them. *Synthesis*, section *Layout at closure*, gives the figures and the proofs.
