Llandeilo-SD interface
======================

This document specifies everything that can be seen at the ports and registers of ``lsd_top``. A
testbench written from it, with the arithmetic of the design document, can check the block
completely.

The block runs on one clock, ``clk`` (400 MHz), and has one reset, ``rst_n``. The SoC's reset
logic must assert and release ``rst_n`` synchronously to ``clk``, as the output of a register
clocked by ``clk`` with only a route between. It must reach the port between 50 ps and 250 ps after
the rising edge of ``clk`` (data ports have up to 1,000 ps), because the block's own reset tree
takes the rest of the cycle. There is only one clock domain, so ``rst_n`` resets the whole block.

Ports
-----

=====================  ======  =====  =================================================================
port                   width   dir    meaning
=====================  ======  =====  =================================================================
clk                    1       in     clock
rst_n                  1       in     active-low reset
paddr                  12      in     APB4 address (byte address, bits 1:0 ignored)
psel                   1       in     APB4 select
penable                1       in     APB4 enable
pwrite                 1       in     APB4 write
pwdata                 32      in     APB4 write data
pstrb                  4       in     APB4 byte strobes
pprot                  3       in     APB4 protection, ignored
prdata                 32      out    APB4 read data
pready                 1       out    APB4 ready, low in reset and in cycle 0 after it
pslverr                1       out    APB4 error
s_axis_chan_tvalid     1       in     channel rows
s_axis_chan_tready     1       out
s_axis_chan_tdata      128     in
s_axis_chan_tuser      14      in     {configuration index (13:10), subcarrier (9:0)}
s_axis_chan_tlast      1       in     last row of the job
s_axis_vec_tvalid      1       in     received vectors
s_axis_vec_tready      1       out
s_axis_vec_tdata       128     in
s_axis_vec_tuser       10      in     subcarrier
s_axis_vec_tlast       1       in     last vector of the job
m_axis_llr_tvalid      1       out    LLRs
m_axis_llr_tready      1       in
m_axis_llr_tdata       256     out
m_axis_llr_tuser       11      out    {error (10), subcarrier (9:0)}
m_axis_llr_tlast       1       out    last vector of the job
irq                    1       out    level interrupt
=====================  ======  =====  =================================================================

The parameters are ``NUM_CORES`` (default 8) and ``STORE_DEPTH`` (default 1,024 subcarriers per
bank). Reduced values exist for formal proofs and layout. With a smaller ``STORE_DEPTH`` the upper
subcarrier bits must be zero.

Stream formats
--------------

A complex value occupies 24 bits, the 12-bit I part in the low half and the 12-bit Q part in the
high half, both with 8 fraction bits. Element ``j`` of a beat sits at bits ``24j + 23`` to ``24j``.

Channel rows
  One beat is one receive-antenna row of one subcarrier's matrix. Element ``j`` (``j < Nt``) is
  ``H[row][j]``. Bits 111:96 hold the noise variance (unsigned, 14 fraction bits), read from the
  first row of each matrix. Bits 127:112 and elements from ``Nt`` up are ignored. A matrix is
  ``Nr`` consecutive beats with the same subcarrier, row 0 first. The configuration index is read
  from the first beat of a job only. ``tlast`` marks the last row of the job.

Vectors
  One beat is one received vector. Element ``i`` (``i < Nr``) is ``y_i``. Bits from ``24 Nr`` up
  are ignored. ``tuser`` is the subcarrier whose channel the vector uses. ``tlast`` marks the last
  vector of the job.

LLRs
  One beat per vector, in the order the vectors were accepted. LLR lane ``i`` is
  ``tdata[8i + 7 : 8i]`` (signed). Lane ``8t + q`` is lane ``q`` of original stream ``t`` as
  defined in the design document, and lanes of streams from ``Nt`` up are zero. ``tuser`` carries
  the vector's subcarrier and an error flag, and ``tlast`` is set on the beat of the vector that
  had ``tlast``.

Every stream follows AXI4-Stream. A source must not withdraw a presented beat, and the block never
withdraws one either.

Jobs and banks
--------------

A job is a configuration, a set of channel matrices (a channel job) and a stream of vectors (a
vector job). Channel jobs and vector jobs are numbered separately from 0 after reset or flush, and
vector job ``n`` uses the channels of channel job ``n``. Job ``n`` owns bank ``n mod 2`` of the
channel store.

A bank is FREE, LOADING, READY or ACTIVE, and records the number of the job that owns it.

* The first beat of channel job ``n`` is accepted only while bank ``n mod 2`` is FREE. The beat
  copies the selected configuration entry into the bank, moves it to LOADING and clears all of its
  loaded flags. Later APB writes to the entry affect later jobs only.
* Each complete matrix is written to its subcarrier's entry and sets the entry's loaded flag. The
  bank turns READY when the end-of-job marker has left the QR unit.
* A beat of vector job ``n`` is accepted only while bank ``n mod 2`` is READY or ACTIVE for job
  ``n``. The first accepted vector moves it to ACTIVE. The bank turns FREE once the store read of
  the job's last vector has been captured, a few cycles after that beat is accepted.

Because a vector carries its channel onward from the store read, job ``n + 2`` can load while job
``n`` still drains from the cores.

An upstream that holds back the vectors of job ``n`` until the channels of job ``n + 2`` have been
accepted deadlocks. The channel input of job ``n + 2`` waits for the bank that job ``n`` frees.

Channel timing
~~~~~~~~~~~~~~

The QR unit takes items, complete matrices and end-of-job markers, in order and only in slot
cycles. A slot cycle is one whose number is a multiple of 16, with cycles numbered from 0, the
first cycle after the reset is released. A flush does not move the slots. The last beat of a
matrix is the beat that completes it, and the last beat of a marker is the job's ``tlast`` beat. A
``tlast`` beat that completes a matrix is therefore the last beat of two items, the matrix first.
A matrix dropped for a framing error is no item.

An item whose last beat is accepted in cycle ``r`` is taken by the QR unit in cycle

    ``g = max(slot(r + 2), g_prev + 16)``

where ``slot(x)`` is the first slot cycle at or after ``x`` and ``g_prev`` is the cycle in which
the previous item since reset or flush was taken. Everything after that follows at fixed offsets.
With ``g_m`` the cycle in which the job's marker is taken:

=====================  ==========================================================================
cycle                  event
=====================  ==========================================================================
``g + 104``            matrix written to its store entry
``g_m + 1``            ``s_axis_chan_tready`` high for the next job's first beat, if its bank is
                       FREE
``g_m + 90``           bank READY, and the job's first vector can be accepted from this cycle on
=====================  ==========================================================================

Within a job, ``s_axis_chan_tready`` is low from cycle ``r + 1`` to cycle ``max(r + 1, g_prev)``
after the last beat of each matrix, and high otherwise. After the ``tlast`` beat it stays low
until the marker has been taken.

For example, take a job whose last row completes its last matrix in cycle 1000 while the QR unit
is idle. The matrix is taken in cycle 1008 and written in 1112, the marker is taken in 1024 and
the bank is READY from cycle 1114. While the QR unit keeps up with the rows, the bank turns READY
108 to 123 cycles after a job's last row, or 92 to 107 cycles after a ``tlast`` that cuts a matrix
short. Rows that arrive faster than one matrix per 16 cycles delay it further.

A bank turns FREE two cycles after advance cycle ``a + 3``, where ``a`` is the advance cycle in
which the job's last vector was accepted. With advance high throughout, that is cycle ``a + 5``.
The first beat of job ``n + 2`` can be accepted from the cycle the bank is FREE, and also no
earlier than ``g_m + 1`` of job ``n + 1``.

Schedule
--------

The vector path runs on a fixed schedule. Every register on it is enabled by one signal, advance,
which is low in cycle ``t`` when the output buffer held six beats or more in cycle ``t - 2``. The
buffer holds eight beats, so it can fill to eight before the path stands still. All cycle counts
below are advance cycles, which equal clock cycles while ``m_axis_llr_tready`` is high. Under backpressure the whole path
freezes and resumes unchanged, so the LLR stream has the same content and order.

Three figures are defined per configuration.

=======  ====================================================================================
figure   meaning
=======  ====================================================================================
P        slot cycles one vector spends in a search slot
II       least cycles between two accepted vectors of one job
L        cycles from the accepted vector beat to its LLR beat
=======  ====================================================================================

With ``M`` points per dimension and ``C_l`` children at level ``l`` (design document),

* ``S_1 = min(K, M)`` and ``S_l = min(K, S_(l-1) C_l)`` for ``l`` from 2 to ``2 Nt``.
* ``e(S, C) = e1 + e2`` with ``e1 = [S >= 1 + 2C]`` and ``e2 = [S >= e1 + 1 + C]``.
* ``P = S_1 + sum over l = 2 .. 2Nt-1 of (2 + S_l - e(S_l, C_l))``.
* ``II = max(ceil(P / NUM_CORES), Nt, ceil((2P + 13) / (4 NUM_CORES)))``. With eight cores the
  last term never binds.
* ``L = 2P + 2 Nt + 34``.

For 4x4 256-QAM with K = 10, ``P = 70``, ``II = 9`` and ``L = 182``. The figures do not depend on
``Nr``. The table at the end of this document lists every legal configuration for eight cores, and
each configuration table entry shows its own figures in read-only registers.

How a vector moves
~~~~~~~~~~~~~~~~~~

Vector number ``v`` counts accepted vectors from reset or flush across jobs. It goes to core
``v mod NUM_CORES`` and slot ``(v div NUM_CORES) mod 2``, slot 0 issuing on even advance cycles and
slot 1 on odd ones. Advance cycles are counted from the first cycle after the reset is released,
which is cycle 0. For a vector accepted in cycle ``a``:

==========================================  ===============================================
time                                        event
==========================================  ===============================================
``a``                                       vector beat accepted
``t = a + Nt + 6``                          context reaches its core
``s = t + 12 + ph``                         first parent issued, ``ph`` (0 or 1) gives
                                            ``s`` the slot's parity
``end = s + 2P``                            slot free for its next vector
``c = t + 12 + 2P + 6``                     result collected from the candidate store
``c + 4`` to ``c + 3 + Nt``                 one stream per cycle in the LLR unit
``a + L``                                   LLR beat presented
==========================================  ===============================================

Acceptance
~~~~~~~~~~

A vector beat presented in cycle ``a`` is accepted when advance is high, its bank is READY or
ACTIVE for its job, no flush is active, and the following hold against earlier vectors:

1. ``a >= a_u + II_u``, where ``u`` is the previous accepted vector.
2. ``s >= end_w``, where ``w`` is the previous vector of the same slot.
3. ``t >= end_x``, where ``x`` is the vector before ``w`` in the same slot, because each slot has
   two context buffers.
4. ``t >= t_y + ceil(S1_y / 2)``, where ``y`` is the previous vector of the same core, because the
   root enumerator takes two nodes per cycle.
5. ``a + L >= a_u + L_u + Nt``, with ``Nt`` of the new vector, so the LLR unit intervals of
   consecutive vectors never overlap and beats leave in order.

Each time is computed with the configuration of the vector it belongs to. Within a job only
condition 1 binds once the job's first ``4 NUM_CORES`` vectors are accepted, because until then an
earlier job's vector can still hold a slot or a context buffer. After a configuration change the others may hold the input for a number of
cycles that depends only on the two configurations and the acceptance times. ``s_axis_vec_tready``
does not depend on ``tvalid`` or on the beat's contents.

Registers
---------

All registers are 32 bits wide. An access to an unmapped address, a write to a read-only register
and a write of an illegal configuration end with PSLVERR, change nothing and count in ERR_APB.
Reads of unmapped addresses return zero. Writes apply ``pstrb`` per byte before the legality
check. Every access completes in two cycles (setup and access phase) with no wait states. A read
returns the value that the register holds in the cycle of its setup phase, and a write takes
effect from the cycle after its access phase.

=======  ==============  ======  =========================================================
offset   name            access  contents
=======  ==============  ======  =========================================================
0x000    ID              RO      0x4C534431
0x004    PARAMS          RO      NUM_CORES (7:0), log2 STORE_DEPTH (15:8), table entries
                                 (23:16)
0x008    CTRL            RW      FLUSH (0)
0x00C    STATUS          RO      bank 0 state (1:0), bank 1 state (3:2), BUSY (4), FLUSHED (5)
0x010    BANK0_JOB       RO      job owning bank 0 (15:0)
0x014    BANK1_JOB       RO      job owning bank 1 (15:0)
0x018    CHAN_JOBS       RO      channel jobs that reached READY
0x01C    VEC_JOBS        RO      vector jobs whose last LLR beat was taken
0x020    VEC_COUNT       RO      LLR beats taken
0x024    IRQ_STATUS      RW1C    JOB_DONE (0), ERROR (1)
0x028    IRQ_ENABLE      RW      JOB_DONE (0), ERROR (1)
0x030    ERR_SHORT       RC      matrices cut short by ``tlast`` (15:0)
0x034    ERR_INDEX       RC      matrices dropped on a subcarrier change (15:0)
0x038    ERR_DUP         RC      matrices loaded twice in one job (15:0)
0x03C    ERR_UNLOADED    RC      vectors of an unloaded subcarrier (15:0)
0x040    ERR_APB         RC      refused APB accesses (15:0)
0x100    CFG0            RW      configuration entry 0
0x104    CFG0_P          RO      P of entry 0
0x108    CFG0_II         RO      II of entry 0
0x10C    CFG0_L          RO      L of entry 0
0x110    CFG1 ...        ...     entries 1 to 15 follow every 16 bytes, up to 0x1FC
=======  ==============  ======  =========================================================

Bank states read as 0 (FREE), 1 (LOADING), 2 (READY) and 3 (ACTIVE). PARAMS shows 16 table
entries. CTRL and IRQ_ENABLE reset to zero. JOB_DONE is set when the LLR beat with ``tlast`` is
taken, and ERROR by every error event, also one whose counter has saturated. RC registers are
read normally and cleared by any write, whatever ``pstrb``. Error counters saturate at 0xFFFF.
IRQ_STATUS bits are set by their events and cleared by writing one. ``irq`` is high while
``IRQ_STATUS & IRQ_ENABLE`` is not zero, one cycle after the bit is set. BUSY is high while any job
is loading, and for every vector from its acceptance until its LLR beat is taken. FLUSHED is high
while FLUSH is set and both paths are empty. The job and beat counters wrap.

Each counter and IRQ_STATUS bit shows its event from the cycle below, and IRQ_STATUS.ERROR is set
in the same cycle as the error counter. ``h`` is the handshake cycle of the beat named, ``g`` the
cycle in which the QR unit takes the later matrix (Channel timing), ``a`` the advance cycle in
which the vector was accepted and ``A`` the access phase of the refused APB access.

==========================================  =====================================================
register                                    holds the event from
==========================================  =====================================================
VEC_COUNT, VEC_JOBS, IRQ_STATUS.JOB_DONE    ``h + 2``, ``h`` the LLR beat (with ``tlast`` for the
                                            last two)
CHAN_JOBS                                   the cycle after the bank turns READY
ERR_SHORT, ERR_INDEX                        ``h + 2``, ``h`` the channel beat that cuts the matrix
                                            or changes the subcarrier
ERR_DUP                                     ``g + 106``, two cycles after the store write
ERR_UNLOADED                                two cycles after advance cycle ``a + 3``, the cycle in
                                            which a job's last vector frees its bank
ERR_APB                                     ``A + 1``
==========================================  =====================================================

Configuration entry
~~~~~~~~~~~~~~~~~~~

======  ==========  =============================  ===========
bits    field       legal values                   reset
======  ==========  =============================  ===========
2:0     NT          1 to 4                         1
6:4     NR          NT to 4                        1
9:8     MOD         0 QPSK, 1 16-QAM, 2 64-QAM,    0
                    3 256-QAM
15:12   K           4 to 12                        4
19:16   LLR_SHIFT   0 to 15                        0
30:24   LLR_CLIP    0 to 127                       127
======  ==========  =============================  ===========

Other bits read as zero and are ignored on writes. A write that would make the entry illegal is
refused, so every entry always holds a legal configuration.

Errors
------

==============================================  ============================================================
case                                            outcome
==============================================  ============================================================
``tlast`` before a matrix has ``Nr`` rows       partial matrix dropped, job ends, ERR_SHORT counts
subcarrier changes inside a matrix              partial matrix dropped, its loaded flag not set by it, a new
                                                matrix starts at that beat, ERR_INDEX counts
matrix for a subcarrier already loaded in the   the later matrix wins, ERR_DUP counts
job
job whose last matrix is dropped                bank still turns READY, entries keep their flags
vector for a subcarrier not loaded in its job   beat sent on schedule with zero LLRs and the error flag,
                                                ERR_UNLOADED counts
zero column (identical columns, zero noise)     ``rsqrt`` saturates, the column gives ``R'_ll = 0``
APB error                                       PSLVERR, no state change, ERR_APB counts
==============================================  ============================================================

Any increment of an error counter sets IRQ_STATUS.ERROR.

Reset and flush
---------------

While ``rst_n`` is low, every ``tready``, ``m_axis_llr_tvalid``, ``pready`` and ``irq`` are low. All
control state resets: the configuration table to its reset values, counters to zero, banks to FREE
with job 0.

The registers take the reset at their asynchronous clear pins, so these outputs fall within the
first cycle in which ``rst_n`` is low, and the clock edge that closes that cycle completes no
handshake at any port. The paths from ``rst_n`` through the clear pins to the outputs are timed
like any other output path, so a neighbour that keeps running sees the fall as an ordinary output
change. This is why ``rst_n`` must not fall at any other point of the cycle. The outputs would
then fall at an untimed point, and a neighbour's registers could see one handshake two ways.

The cycles after the release are numbered from 0, and cycle 0 is the first cycle whose closing edge
of ``clk`` samples ``rst_n`` high. This is the same cycle 0 from which slot cycles and advance
cycles are counted. Each unit that drives a ready keeps a register that the reset clears and every
clock edge sets, and its ready is that register ANDed with the unit's own condition. So every ready
is low in reset and in cycle 0, and from cycle 1 on it follows the rules of this document. No
output port depends on ``rst_n`` through logic.

======================  =================================  ================================================
port                    first cycle that can accept        transfer offered in reset or in cycle 0
======================  =================================  ================================================
``s_axis_chan_tready``  1                                  stays offered and is accepted in cycle 1, as the
                                                           first beat of a job on the FREE bank 0
``s_axis_vec_tready``   1, and only once a bank is READY   stays offered until its bank is READY and the
                        for the vector's job               acceptance rule holds
``pready``              1                                  an access phase in cycle 0 sees ``pready`` low
                                                           and completes in cycle 1
======================  =================================  ================================================

For example, an APB read whose setup phase falls in the last cycle of reset has its access phase in
cycle 0, waits there and completes in cycle 1 with the reset value. A read whose setup phase falls
in cycle 0 completes in cycle 1 with no wait, as any access does. A write that completes in cycle 1
takes effect from cycle 2. A source may keep a beat offered through reset, and nothing offered is
lost, but the block takes nothing before cycle 1.

``pready`` and ``pslverr`` are the only outputs that depend on inputs through logic, on ``psel``
and ``penable``. We keep them so because APB4 completes an access in the cycle in which ``penable``
is high, and a ready taken from a register would add a wait state to every access. Every other
output is driven from a register, or from registers through the read of the output buffer
(``m_axis_llr_tdata``, ``tuser`` and ``tlast``).

FLUSH is set and cleared by software. From the cycle after the write that sets it, and while it
stays set:

* both input ``tready`` are high and every beat is discarded,
* the QR unit, the matrix under assembly and the whole vector path are emptied, both banks return
  to FREE, and the job numbers and vector number restart at 0,
* an LLR beat presented in the cycle of the write or the cycle after it stays valid until it is
  taken, and the rest of the output buffer is dropped. The output buffer still counts the dropped
  beats as held in the first flush cycle, so that count decides advance two cycles later and with
  it the slot parity and acceptance cycles after the flush.

With the write's access phase in cycle ``W``, STATUS shows both banks FREE from ``W + 2``, with
BANK0_JOB and BANK1_JOB at 0, and FLUSHED from ``W + 3`` at the latest. A kept LLR beat delays
FLUSHED until after it is taken.

The configuration table, the error counters, IRQ_STATUS and the beat and job counters are kept.
A flush drops no count already made and makes none for what it discards. ERR_SHORT and ERR_INDEX
count the beats accepted up to cycle ``W``, and beats discarded in the flush are never errors.
ERR_DUP counts a matrix whose store write (``g + 104``) falls no later than ``W + 1``, and the
matrices that the flush drops before that are not counted. ERR_UNLOADED counts a vector whose
advance cycle ``a + 3`` falls no later than ``W``, and the vectors that the flush drops before that
are not counted. An LLR beat kept through the flush is counted in VEC_COUNT when it is taken. Software stops both sources, clears FLUSH and restarts
them with a new job. A flush discards a beat that was stalled on an input, so no stale beat enters
the next job.

Order where requests meet
-------------------------

===========================================================  ============================================
requests                                                     outcome
===========================================================  ============================================
APB write to a configuration entry in the cycle that the     the job gets the old value
first beat of a channel job copies it
APB write to an entry in use by a job                        the job keeps its copy
FLUSH written while a beat is accepted on an input           the beat is accepted, then flushed
FLUSH written while an LLR beat is presented                 that beat stays valid until taken
channel job ``n + 2`` against vector job ``n`` on a bank     the channel job waits until the bank is FREE
bank freed and next channel job in one cycle                 the channel job starts one cycle later
error counter increment and clearing write in one cycle      the write wins
IRQ_STATUS event and write-one-to-clear in one cycle         the event wins
===========================================================  ============================================

Timing table
------------

.. include:: timing_table.rst
