LDPC decoder: design review
===========================

The decoder's plan was reviewed before any design work by a reviewer who had no part in it and
had only the requirements and the plan. The review worked concrete cases through the plan in
ordinary operation, at limits, errors and mode changes, and against the budgets. Each fault below
was fixed in the plan, and each names the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 28 24

   * - id
     - severity
     - failing case
     - fix
     - test or run
   * - LR1
     - high
     - The input wrote each codeword straight into its slot, so at the detector's pace of one beat
       every 9 cycles a slot was held about 547 cycles while it filled. Over four slots that gave
       530 to 550 cycles a codeword against one arriving every 547, so the decoder held the
       detector back and the backlog grew. A test with input every cycle could not show it.
     - A two-codeword input buffer in the input unit takes the fill and the repetition's
       read-modify-write, and a slot is claimed only for the 24-row copy of a complete codeword.
       The throughput target adds input at one beat every 9 cycles, every beat accepted when
       offered.
     - ``ldpc_top_pace_1_2`` to ``ldpc_top_pace_5_6``: 256 codewords of 1,944 bits at each rate,
       one beat offered every 9 cycles, tready checked in every offered cycle; also
       ``ldpc_input_pace`` on the input unit alone
   * - LR2
     - medium
     - FLUSH while beat 3 of an 8-beat codeword was presented kept beat 3 and dropped beats 4 to
       7, so the consumer joined it with the next codeword into one 12-beat packet with the wrong
       tuser.
     - An item whose output has started finishes to its tlast with the flushed flag, then the
       rest is dropped.
     - ``ldpc_top_flush_mid_codeword`` (FLUSH with tready low in mid-codeword, the sink's packet
       checks on) and ``ldpc_top_flush_full``; the flush cases of ``ldpc_units_output``; the item
       flow proof in ``make ldpc-formal`` (order across a flush in mid-codeword, one core)
   * - LR3
     - medium
     - A column's write comes w - 1 + D cycles after its read, not D. At rate 1/2 a weight-8 layer
       of slot A wrote in cycles 16 to 23 and the weight-7 layer of slot B in 23 to 29, so the one
       update path owed two rows in cycle 23 and three check-node states were live at once. A
       rate-5/6 slot beside a rate-1/2 slot overlapped by about 15 cycles per pair of layers.
     - Write phases never overlap: one starts at the later of its last read plus D and the end of
       the previous write phase. The core has three check-node state sets, and the stall rule and
       the scoreboard include the wait.
     - ``ldpc_core_layers`` (weight-8 layers followed by weight-7 layers, and a rate-5/6 slot
       beside a rate-1/2 slot, bit-exact and cycle-exact against the models), the core checker's
       write phase assertions, the sequencer's k-induction proof on a small code table with layers
       of weight 2 to 4 (``make ldpc-formal``), and its bounded run to depth 22 on the twelve
       codes (``make ldpc-formal-full``)
   * - LR4
     - low
     - The latency bound was to hold in every test, including those with random tready, where a
       consumer stall of 3,000 cycles breaks any bound.
     - The bound holds in every test with tready high.
     - the latency check of every ``ldpc_top_*`` test with tready high, against the bound of the
       microarchitecture document for each codeword
