LDPC decoder: verification
==========================

The decoder is checked in Verilator against two reference models that were written from the
documents, not from the RTL: the bit-true decoder and stream model, which give every bit, status
flag and output item, and the core's timing model, which gives every read, write and done cycle
of a core (``dv/ldpc/model``). The tests run with the bound checkers of ``rtl/ldpc/*_checker.sv``
on, so an assertion that fires fails the test. ``make ldpc-test`` runs them all.

==================  ===========================================================================
testbench           what it drives and checks
==================  ===========================================================================
datapath units      the shifters, the check-node lanes, the APP memory and every shape of the RAM
                    wrapper, and the datapath alone on the reads and writes of the timing model
input unit          framing, rate matching, the input buffer and the copy into the cores,
                    against the bench's own reference, with errors and FLUSH
register, dispatch  each unit alone with one to four cores, under random tready, FLUSH and
and output units    reset
core                codewords into both slots against the bit-true model, and every done cycle
                    against the timing model, with FLUSH in mid-decode
top level           whole jobs from APB to ``m_axis_bits`` with one and two cores, random tready
                    and input gaps, every error of the interface, FLUSH and reset
chained             the detector's top level, a deparser in the testbench and the decoder
==================  ===========================================================================

The top-level tests and their cases are listed in ``dv/ldpc/top/test.mk``. The tests below aim
at rules of the input that depend on the items each beat completes, which the port checker takes
from the model, and at the error counts that a FLUSH keeps:

=====================================  ======================================================
test                                   what it drives and checks
=====================================  ======================================================
``ldpc_top_queue_wait``                eight set orders of one-beat jobs (an accepted entry
                                       with and without tlast, a refused entry, an entry of
                                       two codewords cut after one) with two cores, so that a
                                       beat adds up to three items while the first codewords
                                       decode, with no beat taken while six items wait for
                                       their slots and every codeword ready within C_in
``ldpc_top_queue_wait_mix``            runs of 200, 200 and 100 such jobs drawn at random on
                                       fixed seeds
``ldpc_top_queue_wait_random_tready``  the same runs under random tready
``ldpc_top_one_core_queue_wait``       the same runs with one core
``ldpc_top_flush_errors``              FLUSH 0 to 8 cycles after the beat that reveals each
                                       error of the interface, in eleven streams that include
                                       two errors on one beat and a count moved to the next
                                       cycle, with COUNT_FRAMING, COUNT_CONFIG and IRQ_STATUS
                                       read after every flush and compared with the counts
                                       made by its access phase
=====================================  ======================================================

Reset
-----

The top-level testbench changes ``rst_n`` as the SoC's reset register would, only at a rising
edge of ``clk``. Its reset checker, bound into the top, fails a run in which ``rst_n`` changes at
any other time once the clock runs. In every cycle that closes with ``rst_n`` low it also requires
s_axis_llr_tready, m_axis_bits_tvalid, pready and irq to be low, and the source and the sink to
count no handshake. These tests reset the decoder:

=========================  ========================================================================
test                       reset
=========================  ========================================================================
ldpc_top_reset             the power-on reset, then three resets in mid-traffic, released with the
                           next segment's first beat and APB write offered in reset, in cycle 0 or
                           in cycle 1, each taken in the cycle the stream model gives
ldpc_top_one_core_reset    the same with one core
ldpc_top_reset_sync        a reset under random tready after six codewords of n = 1,944 were taken,
                           in a cycle in which the input refuses beats and an output beat is
                           stalled, with the next segment's first beat and a write of IRQ_ENABLE
                           offered in that cycle and held across the reset, then a segment checked
                           against the model and the counters against the beats the sink took
                           since the reset
=========================  ========================================================================

Coverage
--------

``make coverage`` builds every simulation model with Verilator's line and branch counters and
runs every simulation test (``dv/coverage/README.rst``). The decoder's figures count the files
``rtl/ldpc/lsd_ldpc_*.sv`` except the package, the checkers, the bind files and the cover file,
and they are reported apart from the detector's. Each block must reach 90% of its line points and
90% of its branch points on its own. ``make ldpc-coverage`` runs and reports the decoder alone.

Cover points
------------

The events of the test plan are ``cover property`` statements in ``rtl/ldpc/lsd_ldpc_cover.sv``,
bound into the top level, the framing, the dispatch unit and the sequencer. The top-level,
chained, core and input testbenches and those of the register, dispatch and output units bind
them, and the hits of a label are summed over every instance and test. Every point must be hit by the tests, or be listed with its reason in
``dv/coverage/exclusions.txt``, or ``make coverage`` fails. It also fails when a listed point is
hit or when a point has no data.

Streams and registers, bound to ``lsd_ldpc_top``:

==========================  ====================================================================
cover point                 event
==========================  ====================================================================
``input_wait_c``            an LLR beat is presented and refused
``output_backpressure_c``   an output beat is presented with tready low
``output_flushed_c``        an item ends with the flushed flag
``flush_open_job_c``        FLUSH while a job is open on the input
``flush_holding_c``         FLUSH while the input buffer holds a codeword
``flush_beat_waiting_c``    FLUSH while an output beat is presented with tready low
``apb_error_c``             an APB access completes with pslverr
``irq_c``                   irq is high
==========================  ====================================================================

Framing, bound to ``lsd_ldpc_framing``. The error cases are those of the interface, and the rate
matching events count jobs whose entry is accepted:

==========================  ====================================================================
cover point                 event
==========================  ====================================================================
``refused_entry_c``         a job starts with an entry that is refused
``early_tlast_c``           tlast before the job's last codeword is complete
``missing_tlast_c``         the last codeword of a job ends on a beat without tlast
``first_inside_job_c``      a first flag inside an accepted job
``first_ends_refused_c``    a first flag inside a refused job that has had no tlast
``beat_outside_job_c``      the first beat of a run of beats outside a job
``shorten_c``               a job with shortening
``shorten_extra_c``         a job in which some codewords take one more shortened bit
``puncture_c``              a job with puncturing
``puncture_extra_c``        a job in which some codewords take one more punctured bit
``repeat_c``                a job with repetition
``repeat_extra_c``          a job in which some codewords take one more repeated bit
``repeat_wraps_again_c``    the repetition wraps to the start of the transmitted word again
``buffer_full_c``           a beat waits because two complete codewords are held
``short_job_hold_c``        a beat waits because the job's codewords can be three beats or fewer
``queue_full_c``            a beat is offered while the item queue lacks room for it
==========================  ====================================================================

Slot states at a FLUSH, bound to ``lsd_ldpc_dispatch``: ``flush_all_free_c`` (every slot free),
``flush_claimed_c``, ``flush_done_c`` and ``flush_sending_c`` (some slot loading or decoding,
done, or being sent).

Codes, iterations and the schedule, bound to ``lsd_ldpc_seq``:

============================  ==================================================================
cover point                   event
============================  ==================================================================
``code_648_1_2_c`` to         a codeword of each of the twelve codes starts in a core
``code_1944_5_6_c``
``limit_1_c``                 a codeword starts with iteration limit 1
``limit_15_c``                a codeword starts with iteration limit 15
``done_after_15_c``           a codeword is done after 15 iterations
``early_stop_taken_c``        early termination ends a codeword before its limit
``early_stop_not_taken_c``    early termination is on and the criterion fails at the limit
``early_stop_wait_c``         a slot waits for the result of its iteration
``criterion_failed_off_c``    early termination is off and the criterion fails at the limit
``both_slots_c``              both slots of a core are decoding
``code_change_in_core_c``     a codeword starts beside one of another code in the same core
``pending_stall_c``           a read waits for a pending column (the scoreboard)
``sets_stall_c``              a first read waits because three layers hold state sets
``write_back_to_back_c``      a write phase starts in the cycle after the previous one ended
``flush_decoding_c``          FLUSH while a slot decodes
``flush_writing_c``           FLUSH in the middle of a write phase
============================  ==================================================================

The three-state-set stall
-------------------------

``sets_stall_c`` is never hit, because the stall cannot happen with the 802.11 codes. A layer's
first read would wait only if the third most recent layer still held its set, and with layers of
weight 7 or more the two layers between them take long enough for that layer's write phase to
end first. The test ``ldpc_timing_state_sets`` shows this with the timing model. It searches every
state of a core from these starts and fails if a first read ever waits for a set:

* each code alone in a slot, with early termination on and off,
* every ordered pair of codes, in either slot and with either early-termination setting each,
  the second started at every cycle from the first one's start to the end of its third iteration
  alone (the search checks that a slot alone repeats its selections from the third iteration, so
  these offsets meet every phase of it),
* after every iteration of either codeword, the branch in which that codeword ends there, which
  covers every iteration limit and every iteration at which the criterion can end an early
  termination, and
* in each such branch, a new codeword of every code and setting in the slot that ended, started
  at every cycle over one iteration of the other slot, from 24 cycles after the done on (a slot
  is loaded one row a cycle before its start).

States that differ only in iteration counts are searched once. The same search with two state
sets finds the stall, which shows that it can see one. Line and branch counters
give the stall no point of its own, because it is a term of the read decision, so no coverage
exclusion is needed for it. The logic itself is reached by the sequencer's proof on a small code
table (``make ldpc-formal``), whose layers are short enough for a first read to wait for a set
(``dv/ldpc/formal/README.rst``).
