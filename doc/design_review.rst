Design review
=============

The plan was reviewed before any design work by reviewers who had no part in it and who had only the
requirements and the plan. They worked concrete cases through it and reported only faults they could
show. A second review of the plan added the cases R1 to R5. Every fault below was fixed in the
specification before the RTL was written, and the last column names the test or run that covers it. The
rows AR1 to AR4 come from a later review of the change that carries advance through a registered
tree, and were fixed in the documents, the tests and the checkers.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 28 28

   * - id
     - severity
     - failing case
     - fix
     - covering test or run
   * - DR1
     - high
     - With K = 10 and 256-QAM, an early parent marked as issued inside the list lands on the wrong entry, because the merge rewrites the list in the same cycle. One survivor is expanded twice and another never.
     - Early parents' labels go into a side register, and the frozen-list issue skips entries whose label matches.
     - core_required, core_random and core_sweep compare final lists at K = 10 and every other K with the model. The core checker asserts that every survivor of a level is issued exactly once.
   * - DR2
     - high
     - Tied children leave the slicer in zigzag order, not key order (R_ll = 0, b on a midpoint or on a point, saturated PEDs), so the merge builds an unsorted list.
     - An exact midpoint picks the lower point, a zero residual steps down first and R_ll = 0 enumerates upward. The PED has 38 bits, which no legal input saturates. Lists and groups are asserted sorted.
     - core_ties, core_child_order, merge_root and merge_unit, top_corners (identical columns, midpoints, zero residuals, R'_ll = 0), the sortedness assertions of the core and merge checkers, and the merge proof (make formal-merge).
   * - DR3
     - medium
     - With 1x1 QPSK at II = 1 and one-vector jobs, job 8's first vector is accepted while bank 0 is still ACTIVE for job 6 and reads job 6's channels.
     - Each bank carries its owning job, and vectors of job n are accepted only on their own READY or ACTIVE bank.
     - vecpath_dispatch and top_one_vector_jobs (one-vector jobs at II = 1), jobs_chan (jobs n and n + 2 on one bank), the ownership assertions of the jobs checker and the bank ownership proof (make formal).
   * - DR4
     - high
     - The store macro's data is valid only in the cycle after the read. If advance drops then, the data is lost.
     - The store keeps the read data through a freeze. R2 gives the final form.
     - vecpath_store with a freeze after every read phase, top_2x2_16qam_random_tready.
   * - DR5
     - medium
     - A flush while an LLR beat is presented without tready drops tvalid before the handshake.
     - The presented beat stays valid until taken, then the rest of the buffer is dropped.
     - vecpath_outbuf and top_flush (flush with an LLR beat presented and tready low, under the sink's protocol assertions).
   * - DR6
     - medium
     - One lost channel row shifts every later matrix of the job, so most of the bank holds wrong channels with loaded flags set.
     - A subcarrier change inside a matrix drops the partial matrix and starts a new one at that beat, and is counted.
     - jobs_chan and top_errors (one row dropped in mid-job, only that subcarrier's vectors flagged).
   * - DR7
     - low
     - PREADY tied high lets an APB write during reset complete and be lost.
     - PREADY is low while the block is in reset.
     - jobs_regs, top_reset and top_reset_power_on (APB accesses held in reset across the release and set up in cycle 0, both completing in cycle 1, the power-on reset and resets in mid-traffic), and top_reset_sync (a write set up in the cycle before a reset asserted at a clock edge, held across it and completing in cycle 1).
   * - DR8
     - medium
     - The compare stage (PED add then a 64-bit compare) and the slice stage each exceed 2.5 ns at the slow corner.
     - Six-stage loop with the PED add alone in a stage, and all residuals in parallel ordered by their signs.
     - Synthesis at 400 MHz on the layout estimate: the core alone (make synth-core) with 41 ps to spare and the whole block (make synth) with 19 ps. Layout of the core (make pnr-core) with +223 ps setup slack at the slow corner.
   * - DR9
     - medium
     - One MGS engine with one matrix in flight needs about 38 cycles per matrix, so loading 1,024 matrices takes longer than detecting a job.
     - Four column-step stages of 16 cycles with their own multipliers and one shared reciprocal square root.
     - qr_unit (one matrix every 16 cycles, measured), top_2x2_16qam_two_jobs (the second job loads while the first detects).
   * - DR10
     - low
     - A 32-lane LLR unit is four times what any configuration needs.
     - Eight lanes, one stream per cycle.
     - backend_dense (vectors Nt cycles apart), and the latency check of every top-level test.
   * - R1
     - high
     - The MMSE extension leaves sigma^2 ||s||^2 in every PED. For 16-QAM with nv = 0.01 and a gain of 0.1 the decision boundary moves from 2 to 2.2, so hard decisions and amplitude-bit LLRs are biased, and a model written from the plan has the same error.
     - The store keeps beta = nv A^2 per subcarrier. The back end subtracts beta * sum s^2 from every candidate and finds each side's minimum by search, because the corrected list is no longer sorted.
     - model_selfcheck (the bias identity in floating point), backend_dense (bias removal against the model), every top-level test.
   * - R2
     - high
     - With 1x1 QPSK at II = 1, reads in cycles 9 and 10 and advance low in 11: a capture register that holds loses the second read, one that captures loses the first.
     - A holding register captures the macro data in the cycle after every read whatever advance is, and the output register loads from it on resume. The RAM's simulation model scrambles its output in every other cycle.
     - vecpath_store and vecpath_store_macro (reads at II = 1 with freezes in every phase).
   * - R3
     - high
     - After a 4x4 256-QAM job, a 1x1 QPSK vector can be due one cycle after the last 4x4 vector, whose four streams still occupy the LLR unit.
     - The acceptance rule includes the LLR unit: a vector's Nt-cycle interval must start after the previous one ends (condition 5).
     - vecpath_dispatch and top_cfg_change (4x4 256-QAM K = 10 followed by 1x1 QPSK K = 4, 2x2 64-QAM K = 8 and 4x4 QPSK K = 12, every acceptance cycle against the model), the acceptance proof (make formal).
   * - R4
     - high
     - A beat stalled on an input survives a flush, is later accepted as a job of its own and shifts the job pairing of every later job.
     - While FLUSH is set both inputs accept and discard beats, and job numbers and framing restart. Sources resume with a new job.
     - jobs_chan (flush with a stalled channel beat), vecpath_dispatch and top_flush (flush with a stalled vector beat, then a clean job).
   * - R5
     - high
     - A channel job that ends in a partial matrix never makes its bank READY, so its vectors hang the input.
     - An end-of-job marker follows the last matrix through the QR unit in order, also when that matrix is dropped.
     - jobs_chan and top_error_short (a job whose last matrix is cut short still turns READY and its vectors are flagged).
   * - AR1
     - medium
     - With 1x1 QPSK at II = 1 and tready low from a fill of one, the lead drops when the fill reaches six but the leaves stay high for two more cycles, so the fill reaches eight and s_axis_vec_tready drops two cycles later than the documents said (advance low while the buffer holds six or more). On restart it rises two cycles later as well, so a model written from the documents is two cycles early both ways.
     - The microarchitecture and interface documents now say that advance in cycle t is low when the buffer held six beats or more in cycle t - 2 and that the buffer fills to eight, with this freeze and restart as the example.
     - vecpath_outbuf (the lead against fill < 6 in every cycle, the leaf as the lead two cycles later, the fill reaching eight), advance_level_a and advance_delay_a of the output buffer checker, the output-latency proof (make formal).
   * - AR2
     - medium
     - The output buffer's testbench checked advance against fill < 6 and required the highest fill to be exactly six, which fails once the leaf is the lead delayed by two cycles. Tying the leaf to the lead instead would pass without ever driving the buffer past six.
     - The testbench delays the lead by two cycles into the leaf, checks the lead against fill < 6, freezes its back-end model and the writes with the leaf, and requires the fill to reach eight. A second run holds tready high for one cycle and low for one or two around the limit.
     - vecpath_outbuf and vecpath_outbuf_toggle.
   * - AR3
     - low
     - The buffer now reaches seven and eight beats, which no test had covered. A fill count of three bits or a full flag taken from the pointers alone would turn eight into empty, and a lead registered from the current fill rather than the next one would let the fill reach nine.
     - The lead is registered from the next fill (after this cycle's write and pop), as the microarchitecture document states, and the fill count has four bits. The checker compares the fill with its own count of writes and pops and asserts that no beat is written at eight and that the fill never exceeds eight. The limit stays at six, without a spare entry.
     - vecpath_outbuf (fill of eight reached, model fill never above eight), model_fill_a, model_not_full_a, no_write_when_full_a and fill_bound_a of the output buffer checker, the output-latency proof with the same two rules (make formal).
   * - AR4
     - medium
     - FLUSH set and cleared back to back while the path is frozen: the leaves are low in every flush cycle, so a register that cleared its valid bit only under its enable would keep its beat and push it into the next job.
     - Every valid bit of the vector path already clears on flush ahead of its enable. The microarchitecture document now states this, and a bound checker asserts that no valid bit of the store read, the rotation unit, the dispatcher, the cores (slots, root enumerator, metric unit, select and merge registers, candidate store) and the back end is set in the cycle after a flush cycle.
     - top_flush_pulse_frozen (every leaf low in every flush cycle) and top_flush_pulse_window (the lead low and the leaves high in a flush cycle), flush_clears_a of lsd_flush_checker in every top-level test, vecpath_outbuf (flush cycles in both states required).

The reviewers also worked these cases through without finding a fault: P = 70 and II = 9 at 4x4
256-QAM with K = 10, with both early issues always possible; II = 1 for single-stream jobs; the
acceptance rule after a 4x4 256-QAM job changes to 1x1 QPSK or 2x2 64-QAM; the store's macro tile;
the fanout of advance.
