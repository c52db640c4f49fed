LDPC decoder: microarchitecture
===============================

The decoder is a set of cores behind one input unit and one output unit. The input unit frames
jobs, undoes the transmitter's shortening, puncturing and repetition into a two-codeword input
buffer, and copies each complete codeword into the next slot of a fixed rotation. Each core has
two slots and runs their layers alternately, so one slot's write phase hides behind the other's
reads. The output unit takes the slots in the same rotation, so codewords leave in the order they
arrived.

.. code-block:: text

   s_axis_llr -> lsd_ldpc_input (framing, rate matching, input buffer 2 x 24 rows)
                      |  copy 24 rows, start            ^ next slot, free
                      v                                 |
                 lsd_ldpc_core 0 .. NUM_CORES-1 --> lsd_ldpc_dispatch (rotation, slot state, item data)
                 (2 slots each)      done                |
                      |  hard decisions                  v next item
                      +------------------------> lsd_ldpc_output -> m_axis_bits
   APB <-> lsd_ldpc_regs (job table, counters, irq, FLUSH)

Slots and rotation
------------------

There are ``S = 2 * NUM_CORES`` slots, numbered in the rotation order: slot g sits in core
``g mod NUM_CORES`` as its local slot ``g / NUM_CORES``. With two cores the rotation is core 0
slot 0, core 1 slot 0, core 0 slot 1, core 1 slot 1. Every item (a codeword or a marker) takes
the next slot of the fill rotation, and the output unit takes the slots in the same rotation.

A slot is free, loading, decoding, done or sending. The input unit claims the next slot of the
fill rotation when it is free, copies the codeword's 24 rows into it (one row a cycle) and starts
the core. A marker claims its slot too but goes straight to done without the core. The core
reports done with the codeword's status. The output unit waits until the next slot of the output
rotation is done, sends its item and releases the slot after the last beat's handshake.

On FLUSH every slot is freed at once except a slot whose item has a beat presented on
m_axis_bits. That item is finished and its slot released as usual. Both rotation pointers then
point to the slot after it, or stay at the output pointer when no item was being sent. A claim or
a core's done report in the cycle of the flush request is dropped, and a release in that cycle
completes.

The input unit
--------------

Beats pass a three-stage pipeline in which the framing decides what each beat holds (the job's
lengths for the codeword, with or without its extra shortened, punctured or repeated bit, are
worked out beside it) and places its lanes. Each half of the input buffer holds one codeword in
transmitted order, 24 rows of 81 LLRs, so a beat lands at one offset and runs into the next row.
The repetition's read-modify-write runs a row ahead: the next row is read early, with a bypass
from the row write queue, and rows 0 and 1 are kept in registers for the wrap, so no repetition
stalls the input. The copy cuts each block column out of a two-row window of the transmitted
word, puts 127 in the shortened lanes and 0 in the punctured lanes, and loads one row a cycle.
The framing takes a beat only while the item queue has room for three items beyond those that wait
for their slots and those that the beats in its pipeline will add, which it finds from their first
flags and tlast, the job state and the LLRs left in the open codeword. The room is a flag
registered from the next-state counts, and a beat is decided three cycles after its handshake and
never waits for room. A codeword is in the item queue 6 cycles after its last beat's handshake. The
error counts leave the framing one a cycle, four cycles after the handshake of the beat that
reveals them, and in a FLUSH cycle they are held back and dropped.

The core
--------

A core holds per slot the APP memory (24 rows of 81 lanes), the hard decisions (24 rows of 81
bits) and the check-node records and signs of the message memory. Shared by its two slots are the
sequencer, the read shifter, the Z check-node lanes with three state sets, the Q FIFO, the write
shifter and the APP update path.

Each cycle the sequencer can issue one read and one write. A read takes one circulant: the APP
row of its column is read, rotated by the circulant's shift within Z, and the old message of the
circulant is subtracted to give Q for each of the Z rows. Q goes into the check-node state set of
the layer and into the Q FIFO. After the layer's last read, its state set holds min1, min2, the
index and the sign product of every row, and the layer's write phase takes the Q of each
circulant back out of the FIFO in the same order, adds R_new, rotates the row back and writes it
to the APP memory and the hard decisions.

Pipeline
~~~~~~~~

The stages below are counted from the cycle in which the sequencer issues the read or write (its
issue register is loaded at the end of that cycle). The sequencer's rules only use the three
constants of the package, ``READ_TO_WRITE``, ``WRITE_TO_READ`` and ``WRITE_TO_DONE``, and the
datapath must meet them.

=========  ===================================================================================
cycle      read path of a read issued in cycle t
=========  ===================================================================================
t + 1      APP, record and sign memories addressed
t + 2      memory data, rotation by the shift within Z, R_old from the record and sign
t + 3      ``Q = sat(APP - R_old)``, hard decision parity bit
t + 4      Q into the Q FIFO and the sign memory, magnitude and compare into the state set
t + 5      state set holds the circulant (last read: the set is final)
t + 6      parity of the layer's rows closed (last read)
=========  ===================================================================================

=========  ===================================================================================
cycle      write path of a write issued in cycle t
=========  ===================================================================================
t + 1      Q FIFO addressed
t + 2      Q FIFO data
t + 3      ``APP = sat(Q + R_new)`` with R_new from the state set
t + 4      rotation back
t + 5      APP memory and hard decisions written, hard decision change found
t + 7      result of the iteration when this write is its last (``WRITE_TO_RESULT``)
=========  ===================================================================================

A read issued in cycle t addresses the memory in cycle t + 1, so it sees a write issued in cycle
t - 5 or earlier (``WRITE_TO_READ = 5``). A layer's first write may issue 5 cycles after its last
read (``READ_TO_WRITE = 5``), when its state set is final. The write path reads a state set at
most 3 cycles after the write issues, and a read updates its set no earlier than 4 cycles after
it issues, so a layer may start reading into a set in the cycle in which the set's previous
layer issues its last write.

Schedule
~~~~~~~~

These rules decide every read and write cycle of a core. They depend on the codes, limits,
early-termination settings and start cycles of its slots, never on LLR values. The timing model
``dv/ldpc/model/lsd_ldpc_timing.py`` implements them, and the core tests compare the RTL with it to
the cycle.

1. Start. A start in cycle t0 makes the slot active from cycle t0 + 1, at iteration 1, layer 0.
   Its rows must all have been loaded before t0.
2. Selection. A layer is selected in a cycle in which no layer is reading, that is, none has been
   selected yet or the selected layer issued its last read in an earlier cycle. The candidates
   are the slot other than that of the most recently selected layer first, and then that slot.
   A candidate slot is eligible when it is active, has reads left and is not waiting for an
   iteration result (rule 7). The first eligible candidate is selected, and its first read may
   issue in the same cycle. After reset and FLUSH the most recently selected slot counts as slot
   1.
3. Reads. The selected layer issues its circulants in the order of the code tables, one per
   cycle. A read of column c stalls while column c of its slot is pending, and the first read of
   a layer also stalls while three other layers hold a state set. A stalled read issues in the
   first cycle in which neither holds, and no other read issues before it.
4. Pending columns. Column c of a slot is pending from the cycle after a read of c issues until
   ``WRITE_TO_READ - 1`` cycles after the write of c from the same layer issues. A read of c can
   therefore issue ``WRITE_TO_READ`` cycles after that write at the earliest.
5. State sets. A layer holds a state set from the cycle of its first read up to the cycle before
   its last write.
6. Writes. The writes of a layer issue in consecutive cycles, in the order of its reads. The
   first issues at the later of ``READ_TO_WRITE`` cycles after the layer's last read and one cycle
   after the last write of the previously selected layer, of either slot. So write phases never
   overlap and keep the order of selection.
7. Iteration end. The last write of a slot's last layer ends its iteration. When the iteration is
   the slot's limit, or early termination is enabled, the result of the iteration is taken
   ``WRITE_TO_DONE`` cycles after that write. With early termination enabled, the slot is not
   eligible from its last read of the iteration until that cycle. With it disabled, the slot's
   next iteration is selected as usual, before the iteration's writes end.
8. Done. The slot is done ``WRITE_TO_DONE`` cycles after the last write of an iteration that is
   its limit, or whose criterion held with early termination enabled. The core reports done in
   that cycle with the status, and the slot is idle from then on.

A core never stalls a write, and a stall on one slot also stops the other slot's next layer,
because reads issue in order. With both slots decoding, one layer of the partner sits between
consecutive layers of a slot and hides most of ``READ_TO_WRITE`` and ``WRITE_TO_READ``. A slot
alone waits out more of them.

FLUSH drops every read, write and iteration of the core from the cycle after the request, makes
both slots idle without a done report, and leaves the hard decisions of an idle slot unchanged.

Cycle table
~~~~~~~~~~~

``doc/ldpc/timing_table.rst`` is generated from the timing model by
``dv/ldpc/scripts/timing_table.py``. For every code it gives the cycles of each iteration of a slot
alone, and the cycles from start to done of 8 iterations beside a partner of each code, with both
slots started in the same cycle. A core takes one start a cycle, so the tests start a pair one
cycle apart, which the model shows gives the same cycles for every pair.

The table also gives ``T_max(code, limit, early termination)``, the largest start-to-done time
that the model finds for a codeword alone and beside a partner of every code with limit 15 and
early termination on or off, started anywhere from two iterations before the codeword to two
iterations after it. With early termination on, the criterion is taken never to hold, which is
the slowest case.

Latency bound
~~~~~~~~~~~~~

The input unit has the codeword in its buffer, ready for the copy, at most ``C_in = 8`` cycles
after the handshake of its last beat. Complete codewords and markers then wait in an item queue of
eight entries until their slot is free. The copy takes 24 cycles and the start one more. The
output unit presents the first beat of an item at most ``C_out = 4`` cycles after the item is done
and the previous item's last beat was taken, and then one beat a cycle while tready is high. With
m_axis_bits_tready high, the latency of codeword c is at most

``L_bound(c) = C_in + 75 + T_prev + T_own + (S + 10) * (B_max + C_out)``

where ``T_own`` is the larger ``T_max`` of codeword c and of the codeword taken from the input
before it, ``T_prev`` is the largest ``T_max`` of the ``S + 8`` items taken before codeword c (0
for a marker), each for its own code, limit and early-termination setting, and ``B_max = 13`` is
the largest number of beats of a codeword.

The bound follows from what can be ahead of codeword c when its last beat is taken. The items not
yet output then sit in the slots (at most S, each copied already, so done within ``25 + T_prev``
cycles), in the item queue (markers and at most one other codeword) or in the buffer. They leave
in order, each in at most ``B_max + C_out`` cycles once done. The codeword before c and codeword
c itself are copied one after the other as their slots free up, and take at most ``T_own`` to
decode.

Unit ports
----------

The units talk over these signals. Slot numbers are global (0 to S - 1) between the input,
dispatch and output units and local (0 or 1) at a core. Every pulse is high for one cycle.

Input unit to the cores
~~~~~~~~~~~~~~~~~~~~~~~

=============================  =====================  ===========================================
signal                         type                   use
=============================  =====================  ===========================================
input_core_load_valid          logic [NUM_CORES-1:0]  load one row into the core's slot
input_core_load_slot           logic                  local slot
input_core_load_column         logic [4:0]            block column 0 to 23
input_core_load_row            llr_row_t              81 LLRs, lanes Z to 80 zero
input_core_start_valid         logic [NUM_CORES-1:0]  start the slot, after its 24 rows
input_core_start_slot          logic                  local slot
input_core_start_cfg           decode_cfg_t           code, limit, early-termination enable
=============================  =====================  ===========================================

Rows are loaded only into an idle slot, each column once, one row a cycle, and the start comes at
the earliest in the cycle after the last row. A load or start in the cycle of a FLUSH request is
ignored.

Cores to the dispatch and output units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============================  =====================  ======================================================
signal                         type                   use
=============================  =====================  ======================================================
core_dispatch_done_valid       logic per core         pulse, a slot is done
core_dispatch_done_slot        logic per core         local slot
core_dispatch_done_status      decode_status_t        criterion and iterations
output_core_read_slot          logic                  local slot of the hard decision read
output_core_read_column        logic [4:0]            block column
core_output_read_bits          bit_rows_t per core    rows column to column + 4, in the cycle after the read
=============================  =====================  ======================================================

The hard decisions of a slot are stable from its done report until the next row is loaded into
it. A read of column c returns the rows of columns c to c + 4, and a row past column 23 (from a
read of column 20 or later) reads zero in every lane.

Input, dispatch, output and registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============================  =====================  ===========================================
signal                         type                   use
=============================  =====================  ===========================================
dispatch_input_free            logic                  the next slot of the fill rotation is free
dispatch_input_slot            logic [2:0]            that slot
input_dispatch_claim           logic                  pulse, claim it for an item
input_dispatch_meta            item_meta_t            the item's job, code, bit count and flags
dispatch_output_valid          logic                  the next slot of the output rotation is done
dispatch_output_slot           logic [2:0]            that slot
dispatch_output_meta           item_meta_t            its item
dispatch_output_status         decode_status_t        its status, zero for a marker
output_dispatch_release        logic                  pulse, the item's last beat was taken
output_dispatch_sending        logic                  a beat of the item is presented
input_regs_job                 logic [3:0]            job index to read from the table
regs_input_entry               job_entry_t            that entry, in the same cycle
input_regs_framing_error       logic                  pulse, count a framing error
input_regs_config_error        logic                  pulse, count a refused entry
input_regs_open                logic                  a job is open (STATUS bit 0)
input_regs_holding             logic                  the input buffer holds a codeword
dispatch_regs_busy             logic                  a slot is not free
output_regs_codeword           logic                  pulse, a codeword's last beat was taken
output_regs_criterion_fail     logic                  with it, the criterion did not hold
output_regs_job_end            logic                  pulse, an item with end_of_job left
output_regs_sending            logic                  STATUS bit 2
regs_flush                     logic                  pulse, the cycle after the FLUSH write
=============================  =====================  ===========================================

Memories
--------

Arrays over 4,096 bits sit behind ``lsd_ldpc_ram``, a one-read one-write wrapper on the platform's
``fakeregfile`` macros, whose read data come in the cycle after the read. Smaller arrays are
flip-flops. The macro choice and count of each memory are given in the table below.

The wrapper tiles the macro that takes the least area for the array's depth and width, counting
the 2 um halo that layout keeps around every macro. With the sizes of the platform's LEF files
(6.08 x 16.8 um for ``fakeregfile_32x46`` and 8.36 x 28 um for ``fakeregfile_64x64``) that is
209.7 and 395.5 square micrometres a macro, so a tile of a few large macros wins over one of many
small ones of about the same cell area. The platform's ``fakeregfile_128x64`` is not used. Its M4
supply rails end 24 nm from its pins, and the router left hundreds of spacing violations at the
pins of most of the 13 that a core once held. The macro's output is
only defined in the cycle after the read, so a user that needs the word later sets the wrapper's
``READ_HOLD`` parameter, and the wrapper then keeps a copy of the last read word in flops and
returns it until the next read. Each memory sets it as follows.

============================  =========  ==============================================
memory                        READ_HOLD  reason
============================  =========  ==============================================
input buffer halves           1          The copy cuts several block columns from a row
                                         it read some cycles before.
APP, records, signs, Q FIFO   0          The core takes every word in the cycle after
                                         its read.
============================  =========  ==============================================

The hold costs about 4,300 flops in a core (one word of each of its memories), which is why the
core goes without it. A flip-flop array keeps its read word in either setting, since its read
register is needed anyway. A read of the word that is written in the same cycle is undefined and never allowed. The core's
schedule keeps the two apart. A column's APP word is written 5 cycles after its write issues and
read again 6 cycles after that issue at the earliest, and the Q FIFO never reads the entry that
it writes in the same cycle.

The figures below are for one core.

==================  ======================  ==================  ======  ============================
memory              size                    macro               count   reason
==================  ======================  ==================  ======  ============================
APP, per slot       24 x 810 bits           fakeregfile_32x46   2 x 18  One memory per slot, so a
                                                                        load never takes a port of
                                                                        the decoding slot. 24 words
                                                                        fit one row of macros.
Check-node records  32 x 1,782 bits by      fakeregfile_32x46   39      81 rows of scale(min1),
                    slot and layer, 24                                  scale(min2), index and sign
                    used                                                product, 22 bits each.
Signs               184 x 81 bits, slot 1   fakeregfile_64x64   6       3 rows of 2 macros, less
                    from address 96                                     area with the halo than 12
                                                                        of the small macro.
Q FIFO              128 x 810 bits          fakeregfile_64x64   2 x 13  Three layers of 22 in flight
                                                                        need 66 entries, and 128 is
                                                                        two rows of the macro.
Hard decisions      2 x 24 x 81 bits        flops                       Under 4,096 bits, and the
                    (3,888)                                             output unit reads them
                                                                        without an APP port.
State sets          3 x 81 x 23 bits        flops                       Every lane of a set is read
                    (5,589)                                             and written in one cycle, so
                                                                        they are registers.
==================  ======================  ==================  ======  ============================

A core therefore has 75 ``fakeregfile_32x46`` and 32 ``fakeregfile_64x64`` macros, about 13,500
square micrometres of macro area by the Liberty files.

The input buffer has one ``lsd_ldpc_ram`` of 24 x 648 bits for each half, so the copy out of one
half never waits for the fill of the other. Each is a row of 15 ``fakeregfile_32x46``, 30 in all.
With two cores the decoder holds 244 macros.
