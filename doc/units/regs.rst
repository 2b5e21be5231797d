Registers, working copies and output FIFO
=========================================

This page covers the inside of three small pieces: the register block ``sw_regs``, the
working-copy register ``sw_cfg_shadow`` that every datapath unit uses, and the output FIFO
``sw_out_fifo``. What they show at the block ports is specified in :doc:`../interface`.

Register block
--------------

``sw_regs`` takes ``paddr_i`` into ``addr_q`` in the clock in which a transfer is
selected and not yet captured, which is its setup phase, and decodes everything from that
register. At the same edge the mode-word read select is decoded into a one-hot entry
(``read_mode_q``) and a one-hot word (``read_word_q``), and the mode-word read is an AND-OR
over the four tables. A binary select would drive thousands of multiplexer pins from each
address bit, and its buffer tree set the path to ``prdata_o`` in layout. A read, and a write to a control register, act at the clock edge that ends the
access. Read data and ``pslverr_o`` are combinational from ``addr_q`` and the registers,
and both are zero outside the clock that ends the access and during reset. The error is
formed in two parts, so that the checks of a read and of a mode-word write never wait for
the control-register rules, which look at ``pwdata_i`` and ``pstrb_i``. The capture flag ``captured_q`` is set from then until
that edge. When the setup phase fell in reset the flag is still 0 in the first access
clock, so ``pready_o`` is low there and the address is taken instead.

Accesses to the monitor ranges are passed on to ``sw_qmon`` through flops, so that no
path runs from the APB address through both units. ``qmon_req_o.setup`` is high in the
first access clock and ``qmon_req_o.access`` in the second, and ``pready_o`` is low in
both. At the end of the second the monitor's answer is taken into ``qmon_rsp_q``, which
gives ``prdata_o`` and ``pslverr_o`` in the third clock, the one that ends the transfer.
A flop ``out_of_reset_q``, low in reset and in the first clock after it, holds
``pready_o`` low, so every APB output is low in reset.

The four mode entries are flops. Only the bits set in ``mode_word_mask`` exist, and every
read and every decode goes through that mask. A write to a mode word is posted. At the edge
that ends the access, the merged word (byte strobes over the stored word, then the mask),
its mode and its word offset are registered (``merged_q``, ``write_mode_q``,
``write_word_q``). In the next clock the word passes through the clamp of its offset
(:doc:`../interface`, Clamps) and is stored, and the entry's safe flag is updated at the
same edge. The clamp is a handful of small comparators on one 32-bit word. APB keeps at
least one clock between the end of one access and the end of the next, so no access ends
in the clock in which a posted write lands, and every later read and refusal check sees
the stored word. ``pready_o`` is not affected.

``cfg_active_o`` and ``cfg_pending_o`` come straight from flops. They hold ``mode_decode``
of the entry that ``ACTIVE_MODE`` selects and of the entry that ``NEXT_MODE`` selects, and
they are loaded from the next select and the next entry values, so they change at the same
edge as ``ACTIVE_MODE``, ``NEXT_MODE`` and the stored entries. A change of ``ACTIVE_MODE``
or ``NEXT_MODE`` reaches them in the clock after the edge that makes it. A mode word
reaches them in the second clock after its access, one clock after a control register
would. No unit samples them in that clock. The working copies load only on
``load_active`` and ``switch_now``, which follow a control-register write and so come at
least two clocks after any mode-word write, and on a tagged word of an armed switch, whose
pending entry refuses writes. The assertion ``PostedWriteAlone_A`` checks this.

=====================  ===  ===============  ===================================================
Port                   Dir  Type             Meaning
=====================  ===  ===============  ===================================================
``clk_i``, ``rst_ni``  in   1                clock, synchronized active-low reset
APB signals                                  as at the top level
``events_i``           in   ``hw_events_t``  event pulses for counters and interrupt status
``status_i``           in   ``hw_status_t``  levels for ``STATUS``, ``NCO_PERIOD``, ``FREQ`` and
                                             ``IN_FLIGHT``
``qmon_req_o``         out  ``reg_req_t``    monitor-range access, from flops
``qmon_rsp_i``         in   ``reg_rsp_t``    the monitor's answer, taken in ``qmon_rsp_q``
``mode_ctrl_o``        out  ``mode_ctrl_t``  working-copy loads and switch control
``cfg_active_o``       out  ``mode_cfg_t``   decoded active entry
``cfg_pending_o``      out  ``mode_cfg_t``   decoded entry selected by ``NEXT_MODE``
``irq_o``              out  1                registered interrupt
=====================  ===  ===============  ===================================================

Mode control outputs
~~~~~~~~~~~~~~~~~~~~

==========================  ===============================================================
Field of ``mode_ctrl_o``    Behaviour
==========================  ===============================================================
``load_active``             high for one clock after ``rst_ni`` releases and for one clock
                            after the write that clears ``DP_RESET``. Every working copy
                            loads from ``cfg_active_o``.
``switch_now``              high for one clock after an accepted ``SWITCH_NOW`` write while
                            ``DP_RESET`` is 0. Every working copy loads from
                            ``cfg_pending_o``, and ``ACTIVE_MODE`` takes ``NEXT_MODE`` at
                            the end of that clock.
``frame_switch_armed``      ``MODE_STATUS.ARMED``, from the clock after an accepted
                            ``ARM_FRAME`` write until the clock after ``switch_done`` or the
                            ``DP_RESET`` write
``pending_mode``            ``NEXT_MODE``
``dp_reset``                ``CTRL.DP_RESET``
==========================  ===============================================================

``load_active`` and ``switch_now`` are never high in the same clock, because an APB
write takes at least two clocks.

Switch state
~~~~~~~~~~~~

The switch state is the ``ARMED`` flop. It moves as follows, checked in this order at
every clock edge:

==============================================================  ===============  =================================
Condition                                                       ``ARMED`` after  Other effect
==============================================================  ===============  =================================
accepted write to ``CTRL`` with ``DP_RESET`` 1 while ``ARMED``  0                ``SWITCH_ABORTED`` set
``events_i.switch_done`` while ``ARMED``                        0                ``ACTIVE_MODE`` := ``NEXT_MODE``,
                                                                                 ``SWITCH_DONE`` set
accepted ``ARM_FRAME``                                          1
otherwise                                                       unchanged
==============================================================  ===============  =================================

A ``switch_done`` pulse while ``ARMED`` is 0 is ignored.

``IN_FLIGHT`` is a second flop, ``in_flight_q``. It clears at every edge where ``ARMED``
is 0 before the edge or falls at it, and otherwise sets at an edge where the registered
``switch_in_flight`` is high, so it rises two clocks after the request. The framer drops its request as soon as the
interpolator takes it, so the flop is what keeps ``IN_FLIGHT`` high until the tagged word
has left the framer. The top level feeds ``status_i.switch_in_flight`` from the framer's
request valid.

Safe flags
~~~~~~~~~~

Each entry has a flop ``safe_q[m]`` holding the joint rules of the interface page for its
stored words. It changes only at the edge where a posted write to entry m lands, and then
takes ``written_safe``, the rules evaluated on the entry's ``SYNC_MASK``, ``FRAMER_CTRL``,
``LQC_CTRL``, ``DETECT_CTRL`` and ``PR_LEVELS`` as they will be stored. The written word is
the clamped ``merged_q``, and the other four come straight from the entry (``next_word``).
The popcount is a tree of five small adders. The flag and its entry therefore change at
the same edge, and the arming decode only selects one of four flags, which keeps
``pslverr_o`` short. The flags reset to 1, which the reset values satisfy.

The refusals use the flag as follows, with ``target`` the ``NEXT_MODE`` after the write:

- ``MODE_CTRL`` with ``ARM_FRAME`` or ``SWITCH_NOW``, not refused by a switch rule, and
  ``safe_q[target]`` 0;
- ``CTRL`` with byte 0 enabled and bit 0 clear, while ``DP_RESET`` is 1 and
  ``safe_q[ACTIVE_MODE]`` is 0.

Either answers ``PSLVERR`` and raises the internal event ``cfg_refused``, which sets
``IRQ_STATUS.CFG_REFUSED``. The field ``events_i.cfg_refused`` of the shared event type
is not used, because the refusal is decided here.

Counters and interrupts
~~~~~~~~~~~~~~~~~~~~~~~

Each counter adds its event count (0 to 4 for ``adc_clip``, ``rll_corrections`` and
``vit_disagree``, 0 or 1 for the others, among them ``quality_fail``, ``quality_reinit``
and ``quality_restart``) to its old value, or to zero in the clock of a
``CNT_CTRL.CLEAR`` write, and clamps the sum at the all-ones value of its width. The clear
selects the event count after the adder, so that the write decode reaches the counter
through one multiplexer and not through the 48-bit carry.
``IRQ_STATUS`` is updated as ``(status & ~w1c) | set`` where ``set`` holds the events of
the clock, so a set always wins. ``ADC_CLIP`` is set when ``adc_clip`` is not zero and
``QUALITY`` by ``quality_fail``. ``irq_o`` is a flop fed by
``|(IRQ_STATUS & IRQ_ENABLE)``. ``status_i`` is registered once before it is read, so
``STATUS``, ``NCO_PERIOD`` and ``FREQ`` lag the datapath by one clock.

Working copies
--------------

``sw_cfg_shadow`` is a ``WIDTH``-bit register that loads ``active_i`` when
``load_active_i`` is high, otherwise ``pending_i`` when ``load_pending_i`` is high, and
holds in every other clock. It resets to zero. Each unit decides what drives
``load_pending_i`` (``switch_now``, or the tagged word in the bit domain).

Output FIFO
-----------

``sw_out_fifo`` is a 16-entry circular buffer of ``out_word_t`` in flops with 5-bit read
and write pointers. It sits outside the soft reset.

=============================  ===  ======================  ==============================================
Port                           Dir  Type                    Meaning
=============================  ===  ======================  ==============================================
``clk_i``, ``rst_ni``          in   1                       clock, synchronized active-low reset
``dp_reset_i``                 in   1                       ``CTRL.DP_RESET`` level
``in_valid_i``, ``in_word_i``  in   1, ``out_word_t``       word from the framer, never stalled
``m_axis_*``                                                AXI4-Stream master as at the top level
``overflow_o``                 out  1                       pulse in the clock after a word was dropped
=============================  ===  ======================  ==============================================

Each clock does the following:

1. A beat is transferred when ``tvalid`` and ``tready`` are both high, and the read
   pointer advances.
2. An arriving word (``in_valid_i`` high) with ``dp_reset_i`` low is accepted when the
   FIFO held fewer than 16 words at the start of the clock, otherwise it is dropped and
   ``overflow_o`` pulses in the next clock. A word arriving while ``dp_reset_i`` is high
   is discarded without an overflow.
3. A flag ``lost`` is set by a drop and by every clock with ``dp_reset_i`` high. The next
   accepted word is stored with ``user.discontinuity`` ORed with ``lost``, and ``lost``
   clears in that clock.

``tvalid`` is high when the FIFO is not empty. ``tdata``, ``tuser`` and ``tlast`` are the
head entry ANDed with ``tvalid``. A word accepted into an empty FIFO appears on the port in
the next clock, which is the FIFO's latency of 0 words plus 1 clock. ``rst_ni`` empties
the FIFO and clears ``lost``. The entries themselves are not reset, because the output
gating hides them.

Verification
------------

The register testbench reads ``dv/tests/cases/regs/directed.txt``, one APB transfer,
hardware event, status level or port check per line. Register names in that file are
turned into addresses by a small DPI function that includes ``sw/include/sw_prml_regs.h``,
so an offset that differs between the header and the RTL fails the test. The C side only
resolves names and the SystemVerilog side drives the bus, because Verilator rejects timing
controls inside exported DPI tasks. The saturation cases preset a counter flop with
``force``, because 2^32 events are out of reach in simulation.

The proof ``dv/formal/regs_safe`` writes the clamp ranges and the joint rules again on
the decoded fields and reads the stored entries and flags through hierarchical names. It
assumes nothing about the APB master, so back-to-back access phases, which APB4 does not
allow, are covered too. The joint rules are checked on the written entry in the clock in
which a posted write lands, where ``written_safe`` must equal them on ``entry_d``, and the
flags are checked to change only with a write to their entry. With the entry flops taking
``entry_d``, this makes every flag equal to the rules on its stored entry, while the
popcount appears only once per step in the proof. The decoded outputs are checked against
the entries that the selects name in every clock.

Proof ``dv/formal/cfg_shadow`` runs at ``WIDTH`` = 8: the copy changes only at an edge
where a load input was high, and it equals the active input after a ``load_active_i``
clock and the pending input after a clock with only ``load_pending_i``. Proof
``dv/formal/out_fifo`` runs on a 4-entry instance (``DEPTH`` = 4). A free input picks
one accepted word, and the harness records the word as stored and the number of words
ahead of it. It proves that the word leaves exactly when that count reaches zero and
unchanged, and that ``tvalid`` and the payload hold while ``tready`` is low. The
properties of both modules are concurrent assertions as well. The tracker is the module
``dv/units/out_fifo/sw_out_fifo_track_sva.sv``, which the harness instantiates as its
reference and the FIFO testbench instantiates with a word picked at random. The FIFO testbench compares every output in
every clock with a reference queue written from the rules above, and its random case is
generated at test time from a fixed seed.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Run
     - What it covers
   * - ``make test-regs_directed``
     - Reset values, every access type, byte enables, every writable mode-word mask, each
       ``PSLVERR`` case, W1C against a hardware set in the same clock, counters with clear,
       carry, snapshot and saturation, both switch kinds against a stub ``switch_done``,
       soft reset cancelling a switch and meeting ``switch_done``, ``rst_ni`` alone and an
       access in the first clock after it. Every clamp at both ends, after a byte-strobe
       merge and in the decoded active entry. The joint rules at ``ARM_FRAME``,
       ``SWITCH_NOW`` and the end of a soft reset, each checked in the transfer right after
       the write that breaks or mends the entry, with the care count at exactly
       8 x (``TOLERANCE`` + 1) and one below, masked care bits, ``SYNC_LEN`` 0 and above
       32, and ``VIOL_LIMIT`` at 2^``WINDOW_SHIFT`` and one above. ``CFG_REFUSED`` only when
       no switch rule refused first. The quality counters, ``QUALITY`` and the ``STATUS``
       bits ``QUALITY_OK`` and ``FRAME_CONFIRMED``. Both ``ASYM_CTRL`` shifts at and past
       each end of their clamps, and ``BASELINE_SHIFT`` 0, with byte strobes.
       ``DROPOUT_LEVEL`` written as 128, 143 and 145, and its decoded value at reset and after
       a clamp. The decoded active entry keeps its old value in the clock after a
       mode-word access and shows the write one clock later. 1,007 case lines, 1,115
       checks, all pass.
   * - ``make test-top_reg_reset``, ``test-top_reg_first_access``, ``test-top_reg_errors``,
       ``test-top_reg_switch_rules``, ``test-top_reg_irq_w1c``
     - The same rules at the block ports through the C header (``dv/tb/sw_tb_regtests.c``):
       reset values of every mode word, all-ones read-back with the clamps, clamps after
       byte strobes, every value of both ``ASYM_CTRL`` shifts, a refused arm and command
       switch answering ``PSLVERR`` with ``CFG_REFUSED`` and ``irq_o``, a refused end of
       soft reset, and a clamped write, an accepted arm and a refused arm as the first
       accesses after ``rst_ni``. All five pass.
   * - ``make test-top_reg_in_flight``
     - ``MODE_STATUS`` read every 64 clocks across a frame-boundary switch on DVD8 (seed
       15, 12,000 bits). The expected values come from the model's request and
       ``switch_done`` clocks, and no read lies within 8 clocks of an edge. ``IN_FLIGHT``
       must stay high from the request until ``ARMED`` falls. Passes.
   * - ``make test-top_tl_unsafe_CD1``
     - A CD1 stream (seed 1, 12,000 bits) whose entry is written with ``TL_GAIN``
       0x0711_0105 and ``TL_LOSS`` 0x008A_833D. The registers store 0x070E_0105 and
       0x0028_4010, and no wrong bit may leave unflagged. Passes.
   * - ``make test-top_qmon_tap0_soft_reset``
     - A tap-0 capture armed before a 64-clock soft reset on BD4 and stopped after it
       (seed 14, 6,000 bits). ``COUNT`` and every captured word are checked against the
       model, which takes no ADC word while ``DP_RESET`` is 1. Passes.
   * - ``make test-out_fifo_directed``
     - Overflow with ``tready`` held low, the discontinuity flag after a drop and after
       ``dp_reset_i``, ``dp_reset_i`` under backpressure with a beat presented, ``rst_ni``
       with a full FIFO, and a word in the first clock after reset
   * - ``make test-out_fifo_random``
     - 40,000 clocks with random ``tready`` phases, traffic bursts, soft resets and
       resets under traffic (seed 3)
   * - ``dv/formal/cfg_shadow``
     - Load rules, k-induction, unbounded
   * - ``dv/formal/regs_safe``
     - Every clamped field of every entry in range, a clamped word read back in range,
       each ``ASYM_CTRL`` write storing exactly the clamp of the merged shifts,
       ``written_safe`` equal to the joint rules on the written entry, each flag changing
       only with a write to its entry, both decoded outputs equal to the selected entries,
       and no ``load_active``, ``switch_now`` or armed switch on an entry whose flag is
       clear, against free APB inputs. k-induction at depth 3, unbounded, about 100 s
   * - ``dv/formal/out_fifo``
     - Order, loss, duplication, overflow pulse and stall stability, abc pdr, unbounded
