LDPC decoder: interface
=======================

The decoder takes the LLRs of whole jobs on one AXI4-Stream, decodes every codeword of the job
with the code and settings of its job table entry, and gives the decoded information bits of each
codeword on a second AXI4-Stream, in the order the codewords arrived. Software sets up the job
table and reads status and counters over APB4. The arithmetic is in the design document and the
schedule, with the latency bound, in the microarchitecture document.

Ports
-----

The block has one clock and one active-low reset. Widths are in bits.

======================  ===  =====  ============================================================
port                    dir  width  use
======================  ===  =====  ============================================================
clk                     in   1      clock, 400 MHz
rst_n                   in   1      reset, active low, asserted and released synchronously
paddr                   in   12     APB4 address, byte address of a 32-bit register
psel                    in   1      APB4 select
penable                 in   1      APB4 enable
pwrite                  in   1      APB4 write
pwdata                  in   32     APB4 write data
pstrb                   in   4      APB4 write strobes, only 4'b1111 is accepted
pprot                   in   3      APB4 protection, ignored
prdata                  out  32     APB4 read data
pready                  out  1      APB4 ready, low in reset and cycle 0, otherwise high
pslverr                 out  1      APB4 error
s_axis_llr_tvalid       in   1      LLR beat valid
s_axis_llr_tready       out  1      LLR beat ready
s_axis_llr_tdata        in   256    32 LLRs, lane i in bits 8i+7 to 8i
s_axis_llr_tlast        in   1      last beat of the job
s_axis_llr_tuser        in   5      bits 3 to 0 job index, bit 4 first beat of the job
m_axis_bits_tvalid      out  1      output beat valid
m_axis_bits_tready      in   1      output beat ready
m_axis_bits_tdata       out  128    decoded bits, LSB first
m_axis_bits_tlast       out  1      last beat of a codeword or marker
m_axis_bits_tuser       out  24     job index, valid bits and status, below
irq                     out  1      level, high while an enabled status bit is set
======================  ===  =====  ============================================================

The parameter ``NUM_CORES`` (default 2, 1 to 4) sets the number of decoding cores. Each core has
two codeword slots. Any other value stops elaboration with an error.

Reset
-----

The SoC's reset logic must assert and release rst_n synchronously to clk, as the output of a
register clocked by clk with only a route between. It must reach the port between 50 ps and 250 ps
after the rising edge of clk (data ports have up to 1,000 ps), because the block's own reset tree
takes the rest of the cycle. The registers take the reset at their asynchronous clear pins, so every
ready, m_axis_bits_tvalid, pready and irq fall within the first cycle in which rst_n is low, and
the clock edge that closes that cycle completes no handshake at any port. The paths from rst_n
through the clear pins to the outputs are timed like any other output path, so a neighbour that
keeps running sees the fall as an ordinary output change. A fall of rst_n at any other point of
the cycle is not allowed, because the outputs would then fall at an untimed point, and a
neighbour's registers could see one handshake two ways.

We number the cycles after the release from 0, where cycle 0 is the first cycle whose closing
rising edge of clk samples rst_n high. Every unit that drives a ready keeps a one-bit out-of-reset
register, cleared by the reset and set by every clock edge, and its ready is that register ANDed
with the unit's own condition. No output port depends on rst_n through logic, and every ready is
low in reset and in cycle 0. From cycle 1 on, the readies follow the rules of the sections below.

===============  ==============  ================================================================
port             first transfer  a transfer offered earlier
===============  ==============  ================================================================
s_axis_llr       cycle 1         The beat stays offered, as AXI4-Stream requires, and is taken in
                                 cycle 1. Nothing is lost.
APB              cycle 1         An access phase in reset or in cycle 0 sees pready low, waits
                                 and completes in cycle 1. If its setup phase fell in reset, its
                                 address was never decoded, so it completes with pslverr and
                                 changes nothing. So does one whose setup phase is the last
                                 cycle before rst_n falls, because the reset clears its decoded
                                 address. An access whose setup phase falls in cycle 0
                                 completes in cycle 1 with no wait.
m_axis_bits      cycle 1         Nothing is offered before the first codeword is decoded, and
                                 tready is ignored while tvalid is low.
===============  ==============  ================================================================

m_axis_bits_tvalid and irq come from registers and are low in reset.

Every other output comes from a register, except the APB outputs below, which depend on the bus
inputs through logic.

=======  ===============  ======================================================================
port     inputs           reason
=======  ===============  ======================================================================
prdata   psel, penable    Read data are driven in the access phase of a read and are zero
                          otherwise, so a read value never appears outside its access.
pslverr  psel, penable    The error is given only in the access phase, with pready.
=======  ===============  ======================================================================

Input stream
------------

Each beat carries 32 signed 8-bit LLRs, positive favouring 0, from -127 to 127 (an input of -128
is read as -127). A job is the codewords of one job table entry, and it starts with a beat whose
tuser has the first flag set. The job index on that beat selects the entry, and the job index of
later beats is ignored. The entry is read on the job's first beat, so software may rewrite it for
a later job once that beat has been taken.

Every codeword starts on a new beat. Codeword q of a job sends its ``T + r_q`` LLRs (design
document, shortening, puncturing and repetition) in order, LLR m in lane ``m mod 32`` of beat
``m / 32`` of the codeword, so it takes ``ceil((T + r_q) / 32)`` beats. Lanes after its last LLR
in its last beat are ignored. The last beat of the job's last codeword carries tlast.

For example, a 1,944-bit job with no shortening, puncturing or repetition takes 61 beats a
codeword, and the last beat of each codeword holds 24 LLRs and 8 ignored lanes.

s_axis_llr_tready is low while both halves of the input buffer hold codewords that have not yet
been copied into a slot, while six or more complete codewords and markers wait for their slots,
each counted from the handshake of the beat that completes it (the input unit queues eight, and one
beat can add three), in the cycle after a FLUSH request, and in reset and cycle 0. A codeword or
marker waits from that handshake until its slot is claimed, and a FLUSH drops every one that waits.
A beat taken is decided three cycles after its handshake and never waits for room in the queue. In
a job whose entry has a shortening of at least k - 97 and a puncturing of at least n - k - 97, in
which a codeword can take three beats or fewer, the input also takes one beat at a time and holds
tready low while a beat of that job, its last included, is still in its three-stage beat pipeline.
So the hold also delays the first beat of the next job. Otherwise a beat is taken in every cycle.

Output stream
-------------

Each codeword gives its decoded bits, codeword bits 0 to k - s - 1, in ``ceil((k - s) / 128)``
beats. Bit v is in bit ``v mod 128`` of beat ``v / 128``, and the bits after the last valid one in
the last beat are zero. tlast is set on the codeword's last beat.

A marker is a single beat with tlast, tdata zero, zero valid bits, criterion 0 and 0
iterations. It ends a job that could not
be decoded to its end, so the consumer sees the end of every job.

================  =====  =====================================================================
field             bits   meaning
================  =====  =====================================================================
job               3:0    job index of the codeword, on every beat
valid_bits        11:4   valid bits of the beat: 128 on every beat but the last, 1 to 128 on a
                         codeword's last beat, 0 on a marker
criterion         12     the criterion held in the last iteration (last beat only)
iterations        16:13  iterations run, 1 to 15 (last beat only, 0 on a marker)
end_of_job        17     last item of its job (last beat only)
flushed           18     the codeword was finishing its output when FLUSH was requested
                         (last beat only)
framing_error     19     marker of a framing error
config_error      20     marker of a refused job table entry
reserved          23:21  zero
================  =====  =====================================================================

Fields marked "last beat only" are zero on the other beats. A job that ends normally has
end_of_job on the last beat of its last codeword.

Items leave in the order their codewords and markers were taken from the input, whatever the
codes, iteration counts and early terminations. Backpressure on m_axis_bits holds the output and
never changes a bit, a status or the order.

Registers
---------

Every register is 32 bits wide. Reads of reserved bits return zero and writes to them are
ignored. An access to an address that is not in the table or not a multiple of 4, or a write with
pstrb other than 4'b1111, completes with pslverr and changes nothing. A write to a read-only
register or to a reserved offset of a job table entry completes without pslverr and changes
nothing, and a read of CTRL returns zero. prdata is zero outside a read access.

A read returns the value the register holds in the cycle of its access phase, before the events of
that cycle, and a write takes effect at the end of its access phase. After reset an access takes
the two APB cycles with no wait states, and the section on reset gives the first cycles.

=====================  ======  ======  ==========================================================
register               offset  access  fields
=====================  ======  ======  ==========================================================
ID                     0x000   RO      0x4C44_5043
CTRL                   0x004   WO      bit 0 FLUSH, write 1 to flush
STATUS                 0x008   RO      bit 0 a job is open on the input (from its first beat to
                                       its end on the input, dropped beats included), bit 1 the
                                       input buffer holds a codeword or part of one, or a slot is
                                       not free, bit 2 an item is being sent (from its first
                                       presented beat to its last handshake)
IRQ_STATUS             0x00C   RW1C    bit 0 job end, bit 1 criterion failed, bit 2 framing error,
                                       bit 3 configuration error
IRQ_ENABLE             0x010   RW      bits 3 to 0, reset 0
CONFIG                 0x014   RO      bits 2 to 0 NUM_CORES
COUNT_CODEWORDS        0x020   RW      codewords output, write clears
COUNT_CRITERION_FAIL   0x024   RW      codewords output whose criterion did not hold, write clears
COUNT_FRAMING          0x028   RW      framing errors, write clears
COUNT_CONFIG           0x02C   RW      refused job table entries, write clears
JOB_CFG(j)             0x100   RW      bits 1:0 length, 3:2 rate, 7:4 iteration limit (reset 8),
                       + 32 j          bit 8 early-termination enable
JOB_CODEWORDS(j)       0x104   RW      bits 15:0 N_CW
                       + 32 j
JOB_SHORTEN(j)         0x108   RW      bits 15:0 shortening per codeword, 31:16 codewords with one
                       + 32 j          more
JOB_PUNCTURE(j)        0x10C   RW      bits 15:0 puncturing per codeword, 31:16 codewords with one
                       + 32 j          more
JOB_REPEAT(j)          0x110   RW      bits 15:0 repetition per codeword, 31:16 codewords with one
                       + 32 j          more
=====================  ======  ======  ==========================================================

The job table has 16 entries, j from 0 to 15. Offsets 0x114 to 0x11C of each entry are reserved
and read zero. Every field resets to zero except the iteration limit.

The interrupt status bits are set by these events: job end when an item with end_of_job leaves
(its last beat taken), criterion failed when a codeword whose criterion did not hold leaves,
framing error and configuration error at the end of the cycle in which the input unit makes
the count (Errors). ``irq`` is a register
that is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero, in the same cycle as the status bit.
The counters are 32 bits and wrap.

When requests meet on one register in the same cycle:

* an event that sets an IRQ_STATUS bit wins over a write of 1 that clears it, so the bit stays
  set,
* a counter write and a counter event in the same cycle leave the counter at 1,
* an APB write to a job table entry while a job of that entry is open does not change the open
  job, because the entry was read on its first beat.

Job table entries
-----------------

The length field takes 0, 1 and 2 for 648, 1,296 and 1,944 bits, and 3 is reserved. The rate
field takes 0 to 3 for 1/2, 2/3, 3/4 and 5/6. An entry is refused when any of these holds, with
``s_max = shorten_base + (shorten_extra != 0)`` and likewise ``p_max`` and ``r_max``:

* the length is reserved,
* N_CW is zero,
* ``s_max >= k``, so at least one information bit is left in every codeword,
* ``p_max > n - k``,
* ``p_max > 0`` and ``r_max > 0`` together,
* the iteration limit is zero.

Errors
------

Every error has an outcome at the ports, and every job that starts on the input ends with an
item carrying end_of_job on the output.

The count of an error is made in one cycle, in which COUNT_FRAMING or COUNT_CONFIG counts it
(a read shows it from the next cycle) and the IRQ_STATUS bit is set at the end. Each case below
gives that cycle from h, the handshake cycle of the beat that reveals the error. Every beat taken
is decided three cycles after its handshake, so the cycles follow from the ports alone.

==============================  ================================================================
case                            outcome
==============================  ================================================================
refused job table entry         the job's beats are taken and dropped up to its tlast, then one
                                marker with config_error and end_of_job; COUNT_CONFIG counts one
                                in cycle h + 4, where h is the handshake of the job's first beat
tlast before the job's last     every codeword completed before it is decoded and output, an
codeword is complete            incomplete codeword is dropped, then a marker with framing_error
                                and end_of_job; COUNT_FRAMING counts one in cycle h + 4, where h
                                is the handshake of the beat with tlast
no tlast on the job's last      every codeword is decoded, the last without end_of_job, later
beat                            beats are dropped up to the next tlast, then a marker with
                                framing_error and end_of_job; COUNT_FRAMING counts one in cycle
                                h + 4, where h is the handshake of the last beat of the job's
                                last codeword
a first flag inside a job       the open job ends as if its previous beat had carried tlast
                                (marker with framing_error and end_of_job, one count), and the
                                beat starts a new job; COUNT_FRAMING counts one in cycle h + 4,
                                where h is the handshake of the beat with the first flag
a beat without the first flag   the beat is dropped; COUNT_FRAMING counts one at the first beat
outside a job                   of each run of such beats, which ends at a beat with tlast, at a
                                beat with the first flag or at FLUSH, in cycle h + 4, where h is
                                the handshake of that first beat
==============================  ================================================================

One beat can reveal two errors. When a first flag inside a job comes on a beat that also
reveals a framing error of its own job (a tlast that leaves its codeword incomplete, for
example), COUNT_FRAMING counts the first in cycle h + 4 and the second in cycle h + 5. When the
new job's entry is refused, COUNT_FRAMING and COUNT_CONFIG both count in cycle h + 4.
COUNT_FRAMING makes at most one count a cycle, in the order of the beats, and a count whose
cycle an earlier count has taken is made in the next cycle, h + 5. Only the second count of a
beat takes the cycle of a later count, so this happens to a framing error revealed by the beat
taken right after such a beat, and then to one revealed by each next beat of an unbroken run of
consecutive beats with one, and never makes a count later than h + 5.

A refused job whose beats run on without tlast ends at the next beat with the first flag, which
starts a new job, and at a FLUSH. When a first flag ends it, its marker carries framing_error
as well as config_error, and COUNT_FRAMING counts one too.

A run of beats outside a job includes the beat with tlast that ends it, so the next beat without
the first flag starts a new run and counts again. The beat with the first flag that ends a run is
not part of it, and the beats dropped inside a job (a refused job, or after a missing tlast) are
not beats outside a job. The beats that are dropped after a missing tlast stop at a beat
with the first flag in the same way, and that beat starts a new job.

A codeword whose criterion does not hold at its iteration limit is not an error. It is output
with its status and counted in COUNT_CRITERION_FAIL.

Flush
-----

Writing 1 to CTRL.FLUSH drops everything in flight, from the cycle after the write's access
phase. The open job on the input and every codeword in the input buffer or in a slot are dropped,
no marker is sent for them, and the input then waits for a beat with the first flag. An item
whose first output beat is already presented on m_axis_bits is not dropped: it runs to its tlast,
with flushed set on its last beat. When its last beat is presented in the cycle of the write's
access phase or the cycle after it (the only beat of a marker, for example), that beat goes out
unchanged with flushed clear, because a presented beat must not change. The counters and the job table keep their values.

FLUSH drops every framing and configuration error count that has not been made by the cycle of
the FLUSH write's access phase, and such an error is never counted in COUNT_FRAMING, COUNT_CONFIG
or IRQ_STATUS. With the access phase in cycle a, an error whose count the Errors section places
in cycle c is counted when c <= a and dropped when c > a.

Software that flushes must also restart its producer at a job boundary, because the beats of the
interrupted job that arrive after the flush are dropped as beats outside a job, and counted as one
framing error.

Latency and throughput
----------------------

The latency of a codeword runs from the handshake of its last input beat to the handshake of its
last output beat. With m_axis_bits_tready high it is at most the bound given in the
microarchitecture document for its code and iteration limit. The throughput of a stream of one
code follows from the cycle table in the same document.
