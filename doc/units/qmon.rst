Quality monitor and capture buffer
==================================

The quality monitor watches the running channel without touching it. It averages the
squared phase error of the timing loop and the amplitude margin of the Viterbi detector,
counts the run lengths of the decided bits, and keeps a 1024 x 32 capture buffer of one
selected tap around a trigger. Everything it holds is read over APB through the register
block, which forwards the ranges 0x0500 to 0x05FF and 0x1000 to 0x1FFF to it. The register
fields are specified in :doc:`../interface` (section Quality monitor).

The unit is ``sw_qmon`` in ``rtl/qmon`` with the file list ``rtl/qmon/sw_qmon.f``. It
contains ``sw_qmon_regs`` (register decode and read data), two ``sw_qmon_average``
instances (jitter and margin), ``sw_qmon_runs`` (run lengths and histograms) and
``sw_qmon_capture`` (tap select, trigger, ring pointers and the window), which holds the
RAM wrapper ``sw_sp_ram``. The types are in ``sw_qmon_pkg``.

The parameter ``BIN_COUNT_W`` (32) sets the width of the histogram bins, and only the
testbench narrows it. The monitor is outside the soft reset, like the registers, so while
``CTRL.DP_RESET`` is set it sees no valid words.

Ports
-----

==================  ===  =================  ====================================================
Port                Dir  Type               Meaning
==================  ===  =================  ====================================================
``clk_i``           in   1                  80 MHz clock
``rst_ni``          in   1                  asynchronous reset, active low
``reg_req_i``       in   ``reg_req_t``      access forwarded by ``sw_regs`` from flops,
                                            ``setup`` one clock before ``access``
``reg_rsp_o``       out  ``reg_rsp_t``      read data and error, combinational, meaningful while
                                            ``access`` is high
``adc_i``           in   ``adc_word_t``     ADC word at the block input (tap 0)
``fe_i``            in   ``sample_word_t``  front-end output (tap 1)
``interp_i``        in   ``bit_word_t``     interpolator output (tap 2)
``eq_i``            in   ``bit_word_t``     adaptive equalizer output (tap 3)
``detect_i``        in   ``detect_word_t``  decided bits at the framer input (tap 4 and the
                                            histograms)
``phase_err_i``     in   ``phase_err_t``    phase error of the timing loop (its ``phase_err_o``)
``margin_i``        in   ``vit_margin_t``   Viterbi margin, one per word
``defect_start_i``  in   1                  pulse, a defect began
``lock_lost_i``     in   1                  pulse, the timing loop lost lock
``slip_i``          in   1                  pulse, the framer detected a slip
``capture_done_o``  out  1                  pulse in the first clock of ``STATE`` done, to
                                            ``IRQ_STATUS.CAPTURE_DONE``
==================  ===  =================  ====================================================

Register access
---------------

An access acts at the edge that ends its access phase, and a read returns the value
before that edge. ``sw_qmon_regs`` answers an error
(``reg_rsp_o.error`` high, read data zero) for a misaligned address, an unmapped word of
0x0500 to 0x05FF, a write to a read-only register, any write to the window, and a window
read that the capture state refuses (see below). ``pstrb`` selects bytes as for every
register. ``CLEAR``, ``ARM``, ``SOFT_TRIGGER`` and ``STOP`` all sit in byte 3.

Jitter and margin averages
--------------------------

Both averages use one pipeline, ``sw_qmon_average``. A value on the input in clock n is
registered at the end of clock n, squared (jitter) or passed on (margin) at the end of
clock n + 1, and added to the window sum at the end of clock n + 2. The window holds
2^k values, where k is ``JITTER_LOG2`` or ``MARGIN_LOG2``. When the value that completes
the window is added, the result register takes the full sum shifted right by k, which
truncates towards zero, and the sum and the count restart at zero. The new result and
its valid bit read from clock n + 3.

=======  ===================================  =========  =================================
Average  Input value                          Sum width  Result
=======  ===================================  =========  =================================
Jitter   ``error * error``, 23 bits unsigned  38 bits    ``QM_JITTER`` [23:0], never above
         (at most 2^22)                                  2^22, so it never saturates
Margin   ``margin``, 12 bits unsigned         27 bits    ``QM_MARGIN`` [11:0], never above
                                                         4095
=======  ===================================  =========  =================================

For example, with ``JITTER_LOG2`` = 2 and phase errors 3, -5, 0 and 7 the sum of squares
is 83 and ``QM_JITTER`` reads 20.

The timing loop gives one phase error for each decision word that holds exactly one
counted transition and is not held (:doc:`timing_loop`, section Phase detector). Words
with more transitions, held words and the tagged word of a switch give none, so a jitter
window of 2^k values spans more than 2^k words. On the clean DVD4 stream of
``top_qmon_hist_clean``, for example, 3,471 of about 5,000 words give one.

Every write to ``QM_CTRL`` restarts both averages, so a window always runs with one value
of k. A write in clock w empties the pipeline and both sums at the end of clock w: values
on the inputs in clocks w - 2 to w are dropped, a window that would complete in clock w
gives no result, and the next window starts with the first value after clock w. The
result registers and valid bits keep their values, except that ``CLEAR`` zeroes them in
the same edge.

Run-length histograms
---------------------

``sw_qmon_runs`` walks the bits of every valid word on ``detect_i`` in index order, lane 0
first. A run is a maximal sequence of equal decided bits, a mark when the bits are 1 and a
space when they are 0. A run of length n is counted in bin n for n from 1 to 14 and in
bin 15 for every run of 15 bits or more. A run is counted when the bit that closes it
arrives, and only when all of these hold:

- no bit of the run is erased;
- the bit before the run and the bit that closes it are not erased;
- the bit before the run arrived after the last reset, ``CLEAR`` or discontinuity.

A run spans bubbles and word boundaries. An erased bit spoils the run it belongs to and
the runs on either side of it. The first
run after a reset, ``CLEAR`` or discontinuity is never counted, because its start was not
seen. A discontinuity is a valid word whose index is not the index of the previous valid
word plus 4 (modulo 2^16). The bit index restarts at zero after a soft reset, so a run
never spans a soft reset, except in the one case where the last word before it had index
65532. Even then nothing is counted across it, because the timing loop restarts
acquisition after a soft reset and every bit before ``TRACK`` is erased.

For example, take three words with no erasures, ``0 0 1 1``, ``1 0 0 0`` and ``0 1 1 1``
in lane order, right after a reset. The leading zeros start the stream, so their run is
not counted. The 0 in lane 1 of the second word closes a mark of 3, and the 1 in lane 1
of the third word closes a space of 4. Both runs cross a word boundary.

Each bin is a saturating 32-bit counter that stops at 0xFFFF_FFFF. One word can close up
to four runs and at most two of them in one bin, so a bin adds 0 to 2 per clock. A word
on ``detect_i`` in clock n closes runs at the end of clock n + 1, its bin increments are
formed at the end of clock n + 2, and the counters read the new value from clock n + 4.
``CLEAR`` in clock w empties this pipeline, zeroes every bin and restarts the walk as
after a reset at the end of clock w, so every run closed by a bit on ``detect_i`` up to
clock w is lost.

Capture buffer
--------------

The buffer is the single-port RAM ``sw_sp_ram`` of 1024 words, used as a ring. The
capture has four states.

===========  ==============================================================================
``STATE``    Meaning
===========  ==============================================================================
0 idle       after reset, nothing captured, window reads allowed (zero)
1 armed      words are taken into the ring, waiting for a trigger
2 triggered  a trigger was taken, 1024 - ``PRE_COUNT`` words are taken from the trigger on
3 done       the capture ended, window reads allowed
===========  ==============================================================================

A word of the selected tap is taken in every clock in which it is valid and the state is
armed, or triggered with post-trigger words still to take, unless that clock carries an
``ARM`` or ``STOP`` write. The taken word is formatted as the interface page states and
registered, and it is written to the RAM in the next clock. The ring pointers and
``COUNT`` advance on that write, and ``COUNT`` stops at 1024. Once the ring is full every
write replaces the oldest word.

A trigger is taken in a clock in which the state is armed and that clock carries no
``ARM`` or ``STOP`` write. The trigger events are a ``SOFT_TRIGGER`` write in that clock,
and ``defect_start_i``, ``lock_lost_i`` or ``slip_i`` when ``TRIGGER`` selects it. The
word taken in the trigger clock, if any, is the trigger word and the first of the 1024 -
``PRE_COUNT`` post-trigger words. ``PRE_COUNT`` is read in the trigger clock, so a
``SOFT_TRIGGER`` uses the value held before its own write, and a later write affects the
next capture only. When the last post-trigger word is written, the state becomes done at
the end of that clock and ``capture_done_o`` pulses in the next.

``ARM`` in clock w empties the ring and enters armed at the end of clock w, from any
state. A ``STOP`` while armed or triggered enters done at the end of its clock with the
words written so far, including a word taken in the clock before it, and pulses
``capture_done_o``. A ``STOP`` in idle or done does nothing, and so does a
``SOFT_TRIGGER`` outside armed. When one write carries ``STOP`` with ``ARM`` or
``SOFT_TRIGGER``, only the ``STOP`` acts. A ``SOFT_TRIGGER`` in the ``ARM`` write is not
taken. ``TAP`` and ``TRIGGER`` act from the clock after their write.

With ``TAP`` 5 to 7 no word is ever taken. The capture still arms and triggers, and it
stays triggered until a ``STOP``.

Window reads and the RAM port
-----------------------------

Word k of the window (``0x1000 + 4 k``) is the k-th oldest word held, at RAM address
``oldest + k`` modulo 1024, where ``oldest`` is a pointer that is cleared by ``ARM`` and
advances with every write into a full ring. The RAM has one port and one read register,
so a window read is launched in its APB setup phase and its data is on the RAM output in
the access phase, with no wait state. The RAM port is used as follows.

=============  ===============================  =============================================
User           Clock                            Condition
=============  ===============================  =============================================
capture write  the clock after a word is taken  the state is armed or triggered in that clock
window read    the APB setup phase              the state is idle or done in that clock
=============  ===============================  =============================================

A word is taken only in armed or triggered, and the state leaves triggered for done only
at the end of the clock of the last write, while ``ARM`` and ``STOP`` take no word in
their own clock. Every write therefore falls in a clock whose state is armed or
triggered, and no read is launched in such a clock, so the two never meet. The proof
``qmon_capture`` checks this.

A window read answers an error when the state is armed or triggered in its setup phase
or in its access phase. The setup phase matters because the capture can complete between
the two, after the RAM read was refused. A window read of word k with k at or above
``COUNT`` reads zero without an error, and so does a read whose setup phase fell in reset
(the first access after reset, with ``COUNT`` zero anyway).

Latency
-------

============================================================================  ====================
Path                                                                          Clocks
============================================================================  ====================
``phase_err_i`` or ``margin_i`` completing a window, to the new result read   3
``detect_i`` closing a run, to the new bin read                               4
tap word taken, to its RAM write                                              1
last post-trigger write, to ``capture_done_o``                                1
``STOP`` write, to ``capture_done_o``                                         1
window read, setup phase to read data                                         1 (zero wait states)
============================================================================  ====================

Reset
-----

``rst_ni`` clears every register of the unit: both log2 fields and ``CAP_CTRL`` read
zero, the averages and histograms are empty, the run walk starts afresh and the capture
is idle with ``COUNT`` zero. The RAM is not cleared. Nothing reads it before a capture
has written it, because reads at or above ``COUNT`` return zero without using the RAM
data. A reset in the middle of a capture ends it without ``capture_done_o``.

Timing
------

The worst paths run from the RAM macro's data output, whose clock-to-output delay is
7.25 ns at the slow corner, through the read-data multiplexer to ``reg_rsp_o``. The
register block takes the answer straight into a flop, so the read data must stay a plain
multiplexer but has most of the clock. The square of the jitter average and every
32-bit bin adder sit in stages of their own. The synthesis figures of the unit are on
:doc:`../implementation`.

Verification
------------

Both proofs run under ``make formal`` and are unbounded (abc pdr). Each property is
written as a one-expression assertion for SymbiYosys and again as a concurrent assertion
in the RTL, so every unit test checks it as well.

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Proof
     - Instance
     - Properties
   * - ``qmon_capture``
     - ``sw_qmon_capture`` at 8 words, reset free after the first clock
     - A capture write and a window read launch never meet in one clock, and every write
       falls in armed or triggered. A window access in armed or triggered answers an
       error with zero data. ``COUNT`` never exceeds 8, and the last post-trigger clock
       always writes. A capture that completes without ``STOP`` wrote exactly
       8 - ``PRE_COUNT`` words from its trigger, and ``capture_done_o`` pulses only in
       done.
   * - ``qmon_hist``
     - ``sw_qmon_runs`` with 3-bit bins, reset free after the first clock
     - No bin is asked to add more than two in a clock. A bin never decreases except by
       ``CLEAR`` or reset, so it never wraps, and ``CLEAR`` leaves every bin at zero.

The unit tests are file driven. ``dv/units/qmon/gen_vectors.py`` reads a case from
``dv/tests/cases/qmon`` and writes one stimulus line and one expected line per clock.
The expected responses come from a clock-level model of this page inside the generator,
which keeps the captured words as a plain list and walks the runs bit by bit, and was
written without reference to the RTL. The testbench drives the request and every input
from the stimulus, and compares ``reg_rsp_o`` in every access phase and
``capture_done_o`` in every clock. Tap words, phase errors, margins and event pulses are
random in every clock with a fixed seed.

======================  ======================================================================
Test                    Case
======================  ======================================================================
``qmon_tap_*`` (five)   one tap with each trigger, pre-trigger counts 300, 0, 1023 and 512,
                        unselected events arriving at random, every window word read
``qmon_pre_counts``     pre-trigger counts 0, 1, 512 and 1023 with full rings and early
                        triggers, a trigger in the arming clock (not taken) and in the clock
                        after it
``qmon_stop``           stop before and after a trigger, a trigger event and a stop in one
                        clock, soft trigger with stop, arm while armed and while triggered,
                        arm with soft trigger, arm with stop, commands outside a capture, taps
                        5 to 7, tap and trigger changed mid-capture
``qmon_window``         reads and writes refused while armed and triggered, writes refused
                        when done, reads of the whole buffer when done, a read whose setup
                        phase is the last capture write and one a clock later, reads beyond
                        ``COUNT``
``qmon_hist_clean``     d = 2 runs with long runs into the overflow bin, bubbles, ``CLEAR``
``qmon_hist_noisy``     runs of one and two across word boundaries, erasure bursts, index
                        gaps, sparse words, ``CLEAR`` mid-stream and a ``CLEAR`` with its byte
                        disabled
``qmon_hist_saturate``  bins of 4 bits (``BIN_COUNT_W`` = 4) driven past saturation, then
                        cleared
``qmon_averages``       windows of 2^0 to 2^15 values, a restart mid-window, ``CLEAR``, the
                        largest square and margin, byte strobes of ``QM_CTRL``
``qmon_reset``          ``rst_ni`` while armed, while triggered and mid-window, with a read, a
                        window read and an arming write in the first clock after reset
``qmon_regs``           unmapped and misaligned words, addresses outside both ranges,
                        read-only writes, byte strobes of ``CAP_CTRL``
======================  ======================================================================

Every test above passes with ``+verilator+seed+1`` and the vectors of ``--seed 1``. Over
these 14 tests every line and every branch arm of ``rtl/qmon`` is hit (Verilator line
and branch coverage, run on the unit tests alone, not through ``make coverage``). Bin
saturation at the full 32 bits is not reached in simulation and rests on the
``qmon_hist`` proof and on ``qmon_hist_saturate``.

At the top level ``QM_JITTER`` and ``JITTER_VALID`` are read back against the model
(:doc:`../test_plan`, Monitor, error injection and switch pairs). The model takes each
phase error in the clock in which the loop gives it, so one clock of skew at the ``CLEAR``
of ``top_qmon_jitter_noisy`` changes its result, and a late one also changes that of
``top_qmon_hist_noisy``.

The four mutant rows drawn from ``rtl/qmon`` (two in control logic) are all killed by
their tests.
