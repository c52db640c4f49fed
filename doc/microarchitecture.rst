Llandeilo-SD microarchitecture
==============================

The block has two paths that meet only at the channel store. The channel path takes matrices from
the job interface through the QR unit into one bank of the store. The vector path takes each vector
through the dispatcher, the store read, the rotation unit, one of the search cores, the candidate
store, the back end (trace-back and LLR unit) and the output buffer.

.. code-block:: text

   s_axis_chan -> lsd_chan_if -> lsd_qr (lsd_rsqrt) -> lsd_chan_store bank 0/1
                                                             |
   s_axis_vec  -> lsd_dispatch -> store read -> lsd_rotate -> lsd_core x NUM_CORES
                                                             |
   m_axis_llr  <- lsd_outbuf <- lsd_backend <- collection (lsd_dispatch) <- candidate stores
   APB         -> lsd_regs         lsd_bank_ctrl keeps the bank states of both paths

The shared types, widths and the P, II and L functions are in ``lsd_pkg``. Every unit below lists
its ports by group and the cycle at which its outputs appear, counted in advance cycles from the
vector's acceptance in cycle ``a``. These offsets add up to the declared latency, so a unit must
meet its offset exactly.

Advance and the freeze
----------------------

Every register of the vector path, from the dispatcher's acceptance register to the LLR unit's
beat register and the output buffer's own write, loads only when ``advance`` is high, and every
cycle count on the vector path counts only cycles with ``advance`` high. The channel path, the
registers and the bank control ignore it. ``lsd_dispatch`` keeps the slot parity (``phase``),
which toggles on every advance cycle and resets to 0, and hands it to every core.

``lsd_outbuf`` decides advance two cycles ahead (``ADVANCE_LEAD``) in its lead register
``advance_lead_q``. The register loads ``fill < ADVANCE_LIMIT`` from the next fill, that is the
fill after this cycle's write and pop, so the lead in cycle ``t`` is high unless the FIFO holds six
beats or more in cycle ``t``. The FIFO is eight beats deep (``OUT_FIFO_DEPTH``) and
``ADVANCE_LIMIT = OUT_FIFO_DEPTH - ADVANCE_LEAD = 6``. Every register of the path sees advance
through the distribution tree below, as the lead of two cycles before. So advance in cycle ``t`` is
high unless the FIFO held six beats or more in cycle ``t - 2``, and ``s_axis_vec_tready`` drops and
returns two cycles after the fill crosses six.

In the two cycles after the lead drops, up to two more beats are written, one per cycle, so the
fill can reach eight but never more, and no beat is ever written to a full FIFO. For example, with
1x1 QPSK at II = 1 and ``tready`` low, the fill goes 5, 6, 7, 8 in four cycles. The lead drops when
the fill reaches six, the leaves stay high for two more cycles and write two more beats, and then
the path stands still with a full FIFO. When the sink takes beats again, the lead rises once the fill is back at five and
the path resumes two cycles later, so the fill goes down to three before the first new beat
arrives. With ``tready`` held high the fill stays at one or below, advance never drops and every
vector's latency equals L.

A flush clears every valid bit of the vector path whatever the leaves are, so a flush that is set
and cleared in cycles in which the path is frozen still empties it.

Distribution tree
~~~~~~~~~~~~~~~~~

One register cannot drive the 160,000 register enables of the path within a 2.5 ns cycle, so
``lsd_advance_tree`` copies the lead through two levels of registers. Level 1 has one register per
unit (each core, the dispatcher, the store read, the rotation unit, the back end and the output
buffer), and level 2 one register per group of a unit, which we call a leaf. Every leaf is the lead
delayed by exactly two cycles, so all of them fall and rise in the same cycle. The copies carry a
keep attribute, because synthesis would otherwise join the equal registers back into one. Units
take their leaves as a vector port sized by the copy counts in ``lsd_pkg`` (``CORE_LEAVES`` and so
on), and unit testbenches drive every bit from one advance signal.

The register counts below are the flip-flops of each group in the synthesized netlist of the full
design. The lead register drives 13 level-1 registers, and the tree holds 68 registers in all.

==================  ======  ==================================================================
unit                leaves  registers per leaf
==================  ======  ==================================================================
each search core    6       slots (context buffers and slot control) 2,204, root enumerator
                            and root lists 3,760, select register and metric unit 1,446, merge
                            unit 1,511, slot lists 4,184, candidate store 1,690
dispatcher          2       acceptance, stages and context bus 1,234, collection queue and
                            collection register 4,499
channel store       1       read stage and output register 755
rotation unit       1       1,658
back end            2       trace-back 3,281, LLR unit 3,181
output buffer       1       FIFO write 2,147
==================  ======  ==================================================================

The channel store's holding register loads the macro data in the cycle after every read whatever
advance is, and its loaded flags belong to the channel path, so neither is counted.

Vector path timing
------------------

=========================  ========================================================================
cycle                      event
=========================  ========================================================================
``a``                      ``lsd_dispatch`` accepts the beat
``a + 1``                  store read request (bank, subcarrier) from the acceptance register
``a + 3``                  ``lsd_chan_store`` output register holds the entry and loaded flag
``a + 3`` .. ``a+2+Nt``    ``lsd_rotate`` computes ``z_k``, one stream per cycle
``a + 4 + Nt``             ``lsd_rotate`` output register holds the full context
``a + 5 + Nt``             ``lsd_dispatch`` drives the context bus with the core's valid bit
``t = a + 6 + Nt``         the core's context buffer holds the context, root enumeration starts
``s = t + 12 + ph``        the slot's first select
``s + 2P + 5``             the slot's candidate store holds the final list
``c = t + 18 + 2P``        ``lsd_dispatch`` collects the slot's list through the candidate mux
``c + 1``                  ``lsd_dispatch`` collection register holds the list and side data
``c + 10 + Nt - 1``        ``lsd_backend`` presents the finished beat to ``lsd_outbuf``
``c + 10 + Nt = a + L``    ``m_axis_llr`` presents the beat
=========================  ========================================================================

Unit ports
----------

lsd_regs
~~~~~~~~

APB4 slave, the configuration table, CTRL, STATUS, the counters and ``irq``. Outputs
``cfg_table`` (16 ``lsd_cfg_t``) and ``flush``. Inputs are the bank states and jobs from
``lsd_bank_ctrl``, ``busy``, ``flushed``, and one-cycle event pulses ``chan_job_done``,
``vec_job_done``, ``beat_taken``, ``err_short``, ``err_index``, ``err_dup`` and ``err_unloaded``.

lsd_chan_if
~~~~~~~~~~~

Channel stream framing and matrix assembly. On the first beat of a job it asks
``lsd_bank_ctrl`` for the job's bank (``chan_bank_free``, ``chan_bank``), and on acceptance pulses
``chan_job_start`` with the copied ``lsd_cfg_t``. It hands complete matrices and the end-of-job
marker to the QR unit as ``lsd_qr_in_t`` on a valid and ready handshake, and pulses ``err_short``
and ``err_index``.

lsd_bank_ctrl
~~~~~~~~~~~~~

Bank states, owning jobs and both job numbers. Events in: ``chan_job_start``, ``qr_done_valid``
with ``qr_done_bank``, ``vec_accept`` with ``vec_first`` and ``vec_last``, ``vec_bank_release``
with its bank, ``flush``. Outputs: ``chan_bank_free``, ``chan_bank``, ``vec_bank_ok`` (the current
vector job's bank is READY or ACTIVE for it), ``vec_bank``, ``vec_cfg`` (its configuration),
``vec_cfg_next`` (the configuration that ``vec_cfg`` will show in the next cycle), ``bank_clear``
(one pulse per bank when it leaves FREE), the states and jobs for STATUS.

lsd_qr and lsd_rsqrt
~~~~~~~~~~~~~~~~~~~~

Input ``lsd_qr_in_t`` on ``qr_in_valid`` and ``qr_in_ready``, one matrix every 16 cycles, markers
in order. Output ``qr_wr_valid`` with ``lsd_store_wr_t``, and ``qr_done_valid`` with
``qr_done_bank`` when a marker leaves after every earlier write. ``flush`` empties it. The latency
from input to write is at most 112 cycles.

lsd_chan_store and lsd_ram_sp
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two banks of ``STORE_DEPTH`` entries of ``lsd_chan_entry_t`` behind ``lsd_ram_sp``, and a loaded
flag register per entry. Writes from the QR unit set the flag and pulse ``err_dup`` when it was
already set. ``bank_clear`` clears a bank's flags. A read request in cycle ``x`` (advance high)
gives the entry and the flag in the output register in cycle ``x + 2``. The macro's data is valid
only in the cycle after the read, so a holding register captures it there whatever ``advance`` is,
and the output register loads from the holding register when the pipeline was frozen in that cycle.

lsd_rotate
~~~~~~~~~~

Input in cycle ``x``: the store entry, the received samples and the configuration. Output
register in cycle ``x + 1 + Nt``: ``lsd_ctx_t`` with ``z`` in the real layout and R' as stored.
Occupancy is ``Nt`` cycles.

lsd_dispatch
~~~~~~~~~~~~

Vector stream handshake and the acceptance rule of the interface document, the vector number,
core and slot assignment, the store read, the side data (``lsd_side_t``) delay line, the context
bus to the cores (``core_ctx_valid`` per core, ``core_ctx_slot``, ``core_ctx``), the collection
queue of (core, slot, side data, collection time) and the candidate mux into ``lsd_backend``.
Pulses ``vec_accept``, ``vec_bank_release`` and ``err_unloaded``. Keeps ``phase``.

The figures of the acceptance rule (the schedule row of the next vector's configuration and the
bounds that follow from ``Nt``) are registered from ``vec_cfg_next`` in every cycle, whatever
``advance`` is, so they always belong to ``vec_cfg``. ``s_axis_vec_tready`` is then a compare of
registers gated by ``advance``, ``vec_bank_ok`` and ``flush``, and the schedule table stays off the
port path.

lsd_core
~~~~~~~~

Inputs ``advance``, ``flush``, ``phase`` and the context bus (``ctx_valid``, ``ctx_slot``,
``ctx``), registered into the slot's free context buffer. The core runs the root enumerator
(``lsd_root``), the six-stage loop (``lsd_metric`` with ``lsd_child_order``, and ``lsd_merge``) and
partial-sort-bypass, and writes each finished list to the slot's candidate store, output
``cand_list`` (two ``lsd_cand_list_t``), valid from ``s + 2P + 5`` until the slot's next list.

``lsd_child_order`` is combinational: from ``b``, the odd multiples ``rho * (2i + 1)`` for ``i``
from 0 to 7 and the modulation, it gives the full child order (16 indices) and the residuals of
the first four children. ``lsd_merge`` takes a list, its count, a group, its count, K and a
first-of-level flag in its compare cycle, registers them, and gives the new list and count
combinationally in the next cycle, where the core writes them into the slot's list.

lsd_backend
~~~~~~~~~~~

Trace-back (``lsd_traceback``) and the LLR unit (``lsd_llr``). Input in cycle ``x``: the list and
``lsd_side_t`` from the dispatcher's collection register, which is the first register of the back
end's pipeline. Output in cycle ``x + Nt + 8``: ``beat_valid``, 256-bit ``beat_llr``,
``beat_user`` and ``beat_last``, one cycle wide.

lsd_outbuf
~~~~~~~~~~

Eight-beat FIFO that presents a beat written in cycle ``q`` from cycle ``q + 1``, drives the lead
of advance (``advance_lead``) and ``m_axis_llr``, and writes only while its own leaf is high. On flush it keeps a presented beat until it is taken and drops the
rest.
