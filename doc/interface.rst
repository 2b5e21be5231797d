Interface specification
=======================

Stanwood-PRML is seen from outside through four ports on one clock: an ADC input of four
samples per clock, an AXI4-Stream master carrying the detected channel bits, an APB4 slave
for control and status, and one interrupt. Everything on this page is what a testbench or
a driver can observe at those ports. The C header ``sw/include/sw_prml_regs.h`` holds the
register offsets, field shifts and in-place masks under the names used here, with the
prefix ``SW_PRML_`` (``SW_PRML_MW_`` for the words of a mode entry).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - 80 MHz clock, the only clock
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset. Release is synchronized inside by two flops.
   * - ``adc_valid_i``
     - in
     - 1
     - ADC word valid. A clock with it low is a bubble.
   * - ``adc_data_i``
     - in
     - 4 x 8
     - Four offset-binary codes, lane 0 (bits 7:0) oldest
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - AXI4-Stream valid
   * - ``m_axis_tready_i``
     - in
     - 1
     - AXI4-Stream ready
   * - ``m_axis_tdata_o``
     - out
     - 32
     - 32 channel bits as transitions, bit 0 first
   * - ``m_axis_tuser_o``
     - out
     - 43
     - Sideband flags, see below
   * - ``m_axis_tlast_o``
     - out
     - 1
     - Last word of a frame
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 16
     - Byte address
   * - ``pwdata_i``
     - in
     - 32
     - Write data
   * - ``pstrb_i``
     - in
     - 4
     - Write byte enables
   * - ``pprot_i``
     - in
     - 3
     - Ignored
   * - ``prdata_o``
     - out
     - 32
     - Read data, zero on an error and outside the access phase
   * - ``pready_o``
     - out
     - 1
     - Transfer complete. Low during reset and in the wait states below.
   * - ``pslverr_o``
     - out
     - 1
     - Error response, valid in the access phase
   * - ``irq_o``
     - out
     - 1
     - OR of the enabled interrupt status bits, registered

Output stream
-------------

Each AXI4-Stream beat carries 32 channel bits. A channel bit is a transition (1 is a mark
edge), and bit 0 of ``m_axis_tdata_o`` is the first bit in time. A frame always begins at
bit 0 of a new word. The sideband ``m_axis_tuser_o`` is laid out as ``axis_user_t`` in
``sw_pkg``:

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Name
     - Meaning
   * - 31:0
     - ``erase``
     - Erasure flag of the bit in the same position of ``tdata``
   * - 32
     - ``frame_start``
     - This word begins a frame
   * - 33
     - ``sync_found``
     - The sync of this frame was detected, not inserted by the flywheel
   * - 34
     - ``slip``
     - The frame was realigned after a slip
   * - 35
     - ``discontinuity``
     - Words were lost or a datapath reset happened before this word
   * - 36
     - ``frame_error``
     - The frame that this word closes must be treated as erased. It is 0 on every word
       without ``tlast``.
   * - 42:37
     - ``count``
     - Number of valid bits, 1 to 32. It is meaningful on the word with ``tlast``
       (the bits above the count are zero). Every other word carries 32.

``m_axis_tlast_o`` marks the last word of a frame. A frame of 588 bits, for example, takes
19 words, and the last one carries a count of 12 in bits 11:0.

Erasures and frame errors
~~~~~~~~~~~~~~~~~~~~~~~~~

Every wrong bit leaves erased or inside a frame that the ECC must treat as erased (see
below), except the isolated errors of the detector's own noise. Near a row's operating
point that noise moves an isolated transition by one bit at the detector's error rate
(1e-4 at the operating point, see :doc:`accuracy`), and such a bit leaves unflagged for
the ECC to correct. Besides the bits produced outside ``TRACK`` and the bits inside
defects and their guards, two checks erase bits:

- Framing confirmation. Once framing starts, every bit is erased until a sync is found
  (not inserted, not slipped) exactly at the flywheel position. From that sync's first
  bit on, this rule erases nothing until frame lock is lost, or until ``rst_ni``,
  ``CTRL.DP_RESET`` or a command switch. A frame-boundary switch keeps the confirmation.
- Lock quality. The lock-quality check judges the loop residuals over windows of
  2^``WINDOW_SHIFT`` words and erases every bit of a failing window. After the timing
  loop enters ``TRACK`` from acquisition, after a loss of lock, after a re-init issued by
  the check and after any reset, bits stay erased until ``SETTLE_WINDOWS`` judged windows
  in a row have passed, and those windows are erased too. A window is also erased when
  two words in a row inside it, or in the three words after it, have a residual mean
  square above a burst limit that scales with ``MSQ_LIMIT``, which catches short defects
  that the defect detector misses. The exact rules are on the unit page :doc:`units/lqc`
  (Lock-quality check).

``frame_error`` covers what the per-bit flags cannot. A frame may be misaligned although
none of its bits was erased, so the framer sets ``frame_error`` on the frame's last word,
the one with ``tlast``, unless the frame was closed by a sync found exactly at the flywheel
position and opened where the flywheel position was already proven. The flag is therefore
set on a frame closed by a slip, by a sync the flywheel inserted (in ``HOLD`` as well,
because the bits before the defect cannot be judged) or by a loss of frame lock, and on
the next frame after a framing start, a slip or a sync inserted outside ``HOLD``. A frame
opened by a sync inserted in ``HOLD`` keeps the proof, so the bits after a defect can
resume. The exact rule is on the unit page :doc:`units/framer` (Frame errors). The ECC
must treat a frame whose last word carries ``frame_error`` as erased as a whole, from its
``frame_start`` word to its ``tlast`` word, whatever the per-bit flags say.

A frame cut by lost words carries no flag of its own, and the ECC must treat it as erased
like a frame with ``frame_error``. That holds for a frame in which a word after its
``frame_start`` word carries ``discontinuity``, and for a frame whose ``frame_start`` word
is not followed by its ``tlast`` word before the next word with ``discontinuity``.

The port follows AXI4-Stream. Once ``tvalid`` is high, ``tvalid``, ``tdata``, ``tuser``
and ``tlast`` hold until ``tready`` is high. The channel never stalls for the stream. Words
pass through a 16-entry FIFO, and a word arriving while the FIFO holds 16 words is dropped
(see `Output FIFO overflow`_). With the FIFO empty, a word reaches ``tvalid`` one clock
after the framer produces it. While ``tvalid`` is low, ``tdata``, ``tuser`` and ``tlast``
are zero.

Register access
---------------

Addresses are byte addresses and every register is a 32-bit word. The slave takes the
address in the setup phase, and ``paddr_i``, ``pwrite_i``, ``pwdata_i`` and ``pstrb_i``
must stay stable until ``pready_o`` ends the access, as APB4 requires. The access phase
lasts as follows:

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Transfer
     - Wait states
   * - Global registers, mode entries and unmapped addresses outside the monitor ranges
     - 0
   * - Quality monitor range 0x0500 to 0x05FF and capture window 0x1000 to 0x1FFF
     - 2
   * - Any transfer whose setup phase fell in reset (see `Resets`_)
     - 1 more

A monitor access takes four clocks from its setup phase. For example, a read of
``CAP_STATUS`` with its setup phase in clock c has ``pready_o`` low in clocks c + 1 and
c + 2 and ends at the edge after clock c + 3. The monitor sees the access in clock c + 2,
so a write acts on the monitor at the edge that ends that clock, one clock before the
transfer ends, and a read returns the monitor's value in clock c + 2. A driver must
therefore wait for ``pready_o`` on every transfer.

An access answers ``PSLVERR`` (read data zero, no effect) in these cases:

- the address is not word aligned (``paddr_i[1:0]`` not zero);
- the address is unmapped, which includes every word not listed below, the reserved words
  of a mode entry, the unmapped words of the quality monitor range and the reserved
  range 0x0600 to 0x0FFF;
- a write to a read-only register;
- a write refused by the mode-switch rules (see `Mode switching`_);
- a write refused by the safe-setting rules (see `Safe settings`_);
- any access to the capture window while a capture is running (see `Quality monitor`_).

``pstrb_i`` selects the bytes that a write changes. A write-one command bit acts only when
its byte is enabled. Writes to reserved bits of a writable register are ignored and those
bits read as zero. ``pprot_i`` is ignored. A register read returns its value before the
clock edge that ends the access, so a read and a hardware update in the same clock return
the old value.

Address map
-----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Range
     - Contents
   * - 0x0000 to 0x00FF
     - Global registers
   * - 0x0100 + m x 0x100
     - Mode entry m (m = 0 to 3), 64 words
   * - 0x0500 to 0x05FF
     - Quality monitor registers (see `Quality monitor`_)
   * - 0x0600 to 0x0FFF
     - Reserved (unmapped)
   * - 0x1000 to 0x1FFF
     - Capture buffer window, 1024 words

Global registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 14 44

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5357_5052
     - Block identifier (ASCII "SWPR")
   * - 0x004
     - ``VERSION``
     - RO
     - 0x0001_0000
     - ``MAJOR`` [31:16], ``MINOR`` [15:0]
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - ``DP_RESET`` [0]
   * - 0x00C
     - ``MODE_CTRL``
     - RW, W1
     - 0
     - ``NEXT_MODE`` [1:0] RW, ``ARM_FRAME`` [8] W1, ``SWITCH_NOW`` [9] W1
   * - 0x010
     - ``MODE_STATUS``
     - RO
     - 0
     - ``ACTIVE_MODE`` [1:0], ``ARMED`` [8], ``IN_FLIGHT`` [9]
   * - 0x014
     - ``STATUS``
     - RO
     - 0
     - ``LOCK_STATE`` [2:0], ``FRAME_LOCKED`` [4], ``NCO_CLAMPED`` [5],
       ``DEFECT_ACTIVE`` [6], ``QUALITY_OK`` [7], ``FRAME_CONFIRMED`` [8]
   * - 0x018
     - ``NCO_PERIOD``
     - RO
     - 0x0008_1F31
     - ``PERIOD`` [23:0], the NCO bit period in use, in samples with 19 fraction bits.
       After a reset the NCO runs on ``NCO_PERIOD_MIN`` (see :doc:`units/interp`)
   * - 0x01C
     - ``FREQ``
     - RO
     - 0
     - Timing-loop relative frequency, 21-bit two's complement sign-extended to 32 bits
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - One bit per source [17:0], see `Interrupts`_
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - One bit per source [17:0]
   * - 0x030
     - ``CNT_CTRL``
     - W1
     - 0
     - ``CLEAR`` [0]
   * - 0x040
     - ``CNT_ADC_CLIP_LO``
     - RO
     - 0
     - ADC codes at 0 or 255, bits 31:0
   * - 0x044
     - ``CNT_ADC_CLIP_HI``
     - RO
     - 0
     - Bits 47:32 [15:0], snapshot
   * - 0x048
     - ``CNT_RLL_CORR_LO``
     - RO
     - 0
     - Bits flipped by the RLL corrector, bits 31:0
   * - 0x04C
     - ``CNT_RLL_CORR_HI``
     - RO
     - 0
     - Bits 47:32 [15:0], snapshot
   * - 0x050
     - ``CNT_FIFO_OVERFLOW``
     - RO
     - 0
     - Output words dropped
   * - 0x054
     - ``CNT_SYNC_FOUND``
     - RO
     - 0
     - Syncs detected
   * - 0x058
     - ``CNT_SYNC_INSERTED``
     - RO
     - 0
     - Syncs inserted by the flywheel
   * - 0x05C
     - ``CNT_SLIP``
     - RO
     - 0
     - Slips
   * - 0x060
     - ``CNT_FRAME_LOST``
     - RO
     - 0
     - Frame lock losses
   * - 0x064
     - ``CNT_LOCK_LOST``
     - RO
     - 0
     - Timing-loop lock losses
   * - 0x028
     - ``ADAPT_CTRL``
     - RW
     - 0
     - ``TAP_FREEZE`` [0] stops the equalizer's tap updates, ``LEVEL_FREEZE`` [1] stops
       the Viterbi level updates, ``BASELINE_FREEZE`` [2] stops the baseline loop. An
       active defect freezes all three whatever these bits hold.
   * - 0x068
     - ``CNT_DEFECT``
     - RO
     - 0
     - Defects detected (counted at their start)
   * - 0x070
     - ``CNT_VIT_DIS_LO``
     - RO
     - 0
     - Bits where the Viterbi and threshold decisions differ at the detector select,
       bits 31:0
   * - 0x074
     - ``CNT_VIT_DIS_HI``
     - RO
     - 0
     - Bits 47:32 [15:0], snapshot
   * - 0x078
     - ``CNT_QUALITY_FAIL``
     - RO
     - 0
     - Judged lock-quality windows that failed
   * - 0x07C
     - ``CNT_QUALITY_REINIT``
     - RO
     - 0
     - Re-inits of the adaptive loops issued by the lock-quality check, the baseline
       restarts after a slicing offset included
   * - 0x080
     - ``DEFECT_LAST``
     - RO
     - 0
     - ``FIRST`` [15:0] and ``LAST`` [31:16], bit indices of the first and last bit of
       the most recent defect, without guards. ``LAST`` is valid once the defect ended.
   * - 0x084
     - ``BASELINE``
     - RO
     - 0
     - Baseline now subtracted by the asymmetry unit, a sample value sign-extended to
       32 bits (see :doc:`units/asym`)
   * - 0x088
     - ``CNT_QUALITY_RESTART``
     - RO
     - 0
     - Restarts of acquisition issued by the lock-quality check
   * - 0x08C
     - ``CNT_ACQ_RESTART``
     - RO
     - 0
     - Restarts of acquisition by the timing loop's no-progress timer
   * - 0x0A0 + 4k
     - ``EQ_TAPk`` (k = 0 to 10)
     - RO
     - 0
     - Adaptive equalizer tap k in use, two's complement sign-extended (format on the
       equalizer page)
   * - 0x0D0 + 4k
     - ``VIT_LEVELk`` (k = 0 to 9)
     - RO
     - 0
     - Viterbi reference level of branch k in use, two's complement sign-extended (branch
       numbering on the Viterbi page)

Access types: RO is read-only (a write answers ``PSLVERR``). RW is read-write. W1 is a
write-one command that reads as zero. W1C bits are cleared by writing one.

``LOCK_STATE`` reads the timing loop state: 0 ``FREQ_ACQ``, 1 ``PHASE_ACQ``, 2 ``TRACK``,
3 ``HOLD``, 4 ``HOLD_EXPIRED``. ``NCO_CLAMPED`` follows the interpolator's clamp flag,
which is set for each word stepped with a clamped period. It reads 0 in clocks without a
stepped word, even while the period in use is clamped, so software that must not miss a
clamp uses ``IRQ_STATUS.NCO_CLAMP``.
``QUALITY_OK`` is high while the lock-quality check lets bits through. ``FRAME_CONFIRMED``
is high while the framer is framed and a sync has been found at the flywheel position
since framing started. Both describe the units at the framer input, so they lead the
output stream by the framer's delay.
``STATUS``, ``NCO_PERIOD`` and ``FREQ`` follow the datapath with one clock of delay.
``MODE_STATUS.IN_FLIGHT`` rises two clocks after the framer requests a frame-boundary
switch and falls together with ``ARMED`` (see `Mode switching`_).

Counters
~~~~~~~~

Every counter saturates at its all-ones value. The two clip and RLL counters are 48 bits
wide because up to four events can arrive per clock. They read as two words. A read of the
``_LO`` word returns bits 31:0 and copies bits 47:32 into a snapshot register, which the
``_HI`` word returns, so software reads ``_LO`` first and then ``_HI``. A read of ``_HI``
alone returns the snapshot of the last ``_LO`` read. Each wide counter has its own
snapshot. The other counters are 32 bits and read in one word.

Writing 1 to ``CNT_CTRL.CLEAR`` zeroes every counter and both snapshots. Events in the
clock of the clearing write are counted on top of the zero, so no event is lost.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Bit
     - Name
     - Set by
   * - 0
     - ``FIFO_OVERFLOW``
     - An output word was dropped
   * - 1
     - ``SWITCH_DONE``
     - A frame-boundary switch completed
   * - 2
     - ``SWITCH_ABORTED``
     - ``CTRL.DP_RESET`` was set while a switch was armed
   * - 3
     - ``LOCK_ACQUIRED``
     - The timing loop entered ``TRACK``
   * - 4
     - ``LOCK_LOST``
     - The timing loop lost lock
   * - 5
     - ``HOLD_EXPIRED``
     - The hold limit ran out
   * - 6
     - ``SYNC_INSERTED``
     - The flywheel inserted a sync
   * - 7
     - ``FRAME_LOST``
     - Frame lock dropped after the programmed misses
   * - 8
     - ``SLIP``
     - A slip was detected
   * - 9
     - ``DEFECT_START``
     - A defect began
   * - 10
     - ``DEFECT_END``
     - A defect ended
   * - 11
     - ``NCO_CLAMP``
     - The NCO step was clamped
   * - 12
     - ``ADC_CLIP``
     - At least one ADC code was at 0 or 255
   * - 13
     - ``CAPTURE_DONE``
     - A capture ended, with its last post-trigger word or by ``STOP``
   * - 14
     - ``QUALITY``
     - A judged lock-quality window failed
   * - 15
     - ``CFG_REFUSED``
     - A write was refused by a joint safe-setting rule (see `Safe settings`_)
   * - 16
     - ``QUALITY_RESTART``
     - The lock-quality check restarted acquisition, because a residual stayed out of
       range after its loop was re-initialized (see :doc:`units/lqc`)
   * - 17
     - ``ACQ_RESTART``
     - The timing loop restarted acquisition from the nominal period because it made no
       progress (see :doc:`units/timing_loop`)

A status bit is set by its hardware event and stays set until software writes 1 to it.
When an event and a clearing write hit the same bit in the same clock, the bit stays set.
``irq_o`` is high in the clock after any bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``, and low in the clock after none is.

Quality monitor
---------------

The quality monitor measures the channel while it runs and keeps a 1024 x 32 capture
buffer of one selected tap. Its registers sit at 0x0500 to 0x05FF. The capture buffer is
read through the window at 0x1000 to 0x1FFF, where word k at ``0x1000 + 4 k`` is the k-th
oldest captured word. Every other word of the range is unmapped.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 62

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x500
     - ``QM_CTRL``
     - RW, W1
     - ``JITTER_LOG2`` [3:0] and ``MARGIN_LOG2`` [11:8], RW, set the averaging windows to
       2^n phase-error samples and 2^n Viterbi words. ``CLEAR`` [31], W1, zeroes the
       histograms and restarts both averages.
   * - 0x504
     - ``QM_JITTER``
     - RO
     - Mean square phase error of the last complete window [23:0], in squared
       phase-detector LSBs, the sum of the squares shifted right by ``JITTER_LOG2``
   * - 0x508
     - ``QM_MARGIN``
     - RO
     - Mean amplitude margin of the last complete window [11:0], the sum of the margins
       shifted right by ``MARGIN_LOG2``
   * - 0x50C
     - ``QM_STATUS``
     - RO
     - ``JITTER_VALID`` [0] and ``MARGIN_VALID`` [1], a window has completed since the
       last reset or ``CLEAR``
   * - 0x510
     - ``CAP_CTRL``
     - RW, W1
     - ``TAP`` [2:0], ``TRIGGER`` [5:4] and ``PRE_COUNT`` [25:16] RW. ``ARM`` [28],
       ``SOFT_TRIGGER`` [29] and ``STOP`` [30] W1.
   * - 0x514
     - ``CAP_STATUS``
     - RO
     - ``STATE`` [1:0] (0 idle, 1 armed, 2 triggered, 3 done), ``TRIGGERED`` [2] (a
       trigger was taken), ``COUNT`` [26:16] words held, 0 to 1024
   * - 0x580 + 4 (n - 1)
     - ``HIST_MARKn``
     - RO
     - Marks (runs of NRZ ones) of length n, n = 1 to 14. ``HIST_MARK15`` at 0x5B8 counts
       every mark of 15 bits or more.
   * - 0x5C0 + 4 (n - 1)
     - ``HIST_SPACEn``
     - RO
     - Spaces (runs of NRZ zeros) of length n, as for marks

Taps and triggers
~~~~~~~~~~~~~~~~~

One capture word is written per valid word of the selected tap. Samples are captured as
their eight most significant bits, lane 0 in bits 7:0.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - ``TAP``
     - Source
     - Capture word
   * - 0
     - ADC input
     - four codes as received
   * - 1
     - Front-end output
     - four samples, bits 9:2 of each
   * - 2
     - Interpolated samples (bit word)
     - four samples, bits 9:2 of each
   * - 3
     - Equalizer output
     - four samples, bits 9:2 of each
   * - 4
     - Decisions at the framer input
     - NRZ bits [3:0], erasures [7:4], bit index of lane 0 [31:16]

Values 5 to 7 of ``TAP`` capture nothing, so such a capture stays triggered until a
``STOP``. ``TRIGGER`` selects the event that ends the pre-trigger part: 0 ``SOFT_TRIGGER``
only, 1 defect start, 2 loss of lock, 3 slip. A software trigger is always taken,
whatever ``TRIGGER`` holds. ``TAP`` and ``TRIGGER`` act from the clock after their write.

Capture sequence
~~~~~~~~~~~~~~~~

Writing ``ARM`` empties the buffer and starts the capture (``STATE`` armed). Words are
taken from the clock after the arming write, and the buffer fills as a ring. The first
trigger event after the arming write ends the pre-trigger part (``STATE`` triggered,
``TRIGGERED`` set). The word of the trigger clock, or the first word after it, is the
trigger word, and the capture takes 1024 - ``PRE_COUNT`` words from it on, using the
``PRE_COUNT`` held in the trigger clock, and stops (``STATE`` done,
``IRQ_STATUS.CAPTURE_DONE`` set). The buffer then holds up to ``PRE_COUNT`` words before
the trigger word and the rest after it, fewer before it when the trigger came early.
``STOP`` ends the capture at once with the words taken before its clock (``STATE`` done),
and sets ``CAPTURE_DONE`` too. ``STOP`` in idle or done and ``SOFT_TRIGGER`` outside armed
do nothing. A soft reset leaves the capture running, and the datapath simply delivers no
words while it lasts. ``rst_ni`` ends a capture without ``CAPTURE_DONE``.

The window answers ``PSLVERR`` to a read when ``STATE`` is armed or triggered in either
of its two wait states, so capture writes and APB reads never share the RAM. Every
write to the window answers ``PSLVERR``. A window read in the idle or done state reads
zero beyond ``COUNT``.

Statistics
~~~~~~~~~~

``QM_JITTER`` and ``QM_MARGIN`` hold the result of the last complete window, read from
the third clock after the clock in which the window's last value was at the monitor.
Every write to ``QM_CTRL`` restarts both averages. The values in flight and the partial
sums are dropped, and a window completing in the clock of the write gives no result.
``CLEAR`` also zeroes ``QM_JITTER``, ``QM_MARGIN`` and both valid bits.

A run of the decided bits at the framer input (bubbles carry no bits) is counted when the
bit that closes it arrives, and only when no bit of it, neither the bit before it nor
the closing bit, is erased, and the bit before it arrived after the last ``rst_ni``,
``CLEAR`` or index discontinuity (a valid word whose index is not the previous index plus
4). The first run after any of these is therefore never counted. Every bin is a 32-bit
counter that saturates at 0xFFFF_FFFF. A bin reads a run from the fourth clock after the
clock in which its closing bit was at the monitor. ``CLEAR`` zeroes every bin and drops
every run closed up to its own clock. The unit page :doc:`units/qmon` gives the clock-level
rules.

Mode entries
------------

Each mode entry holds every per-format field. Entry m starts at ``0x0100 + m x 0x100``
and word w of it is at ``0x0100 + m x 0x100 + 4 w``. Every field is RW. The words below
are mapped, and every other word of the entry is reserved (unmapped). The fields are
decoded by ``mode_decode`` in ``sw_pkg``, and their meaning and format are on each unit
page. The fields marked "clamped" are limited at write as described in `Safe settings`_.

Every entry resets to the same values. They are 0 except in the words below, which are
chosen inside the safe region because entry 0 is loaded at reset without any check. They
are not recommended settings for any format.

.. list-table::
   :header-rows: 1
   :widths: 10 22 18 50

   * - Word
     - Name
     - Reset
     - Fields at reset
   * - 26
     - ``TL_ACQ``
     - 0x0000_1000
     - ``ACQ_TIMEOUT`` 4096
   * - 29
     - ``SYNC_MASK``
     - 0xFFFF_FFFF
     - ``MASK`` all ones
   * - 30
     - ``FRAMER_CTRL``
     - 0x0000_0020
     - ``SYNC_LEN`` 32, ``TOLERANCE`` 0
   * - 32
     - ``ASYM_CTRL``
     - 0x0000_0600
     - ``BASELINE_SHIFT`` 0 (digital-sum term off), ``CROSS_SHIFT`` 6
   * - 34
     - ``EQ_CTRL``
     - 0x0000_0008
     - ``MU_SHIFT`` 8
   * - 49
     - ``DEF_LEVEL``
     - 0x0032_0090
     - ``DROPOUT_LEVEL`` 144, ``BRIGHT_LEVEL`` 50
   * - 50
     - ``DEF_GUARD``
     - 0x0000_4038
     - ``PRE_GUARD`` 56, ``POST_GUARD`` 64
   * - 52
     - ``LQC_CTRL``
     - 0x0000_0103
     - ``WINDOW_SHIFT`` 3, ``SETTLE_WINDOWS`` 1, ``VIOL_LIMIT`` 0
   * - 53
     - ``LQC_LIMIT``
     - 0x0001_0101
     - ``MEAN_LIMIT``, ``MSQ_LIMIT`` and ``PHASE_LIMIT`` 1
   * - 54
     - ``DEF_HYST``
     - 0x0040_0060
     - ``DROPOUT_HYST`` 96, ``BRIGHT_HYST`` 64

The mapped words:

.. list-table::
   :header-rows: 1
   :widths: 10 20 52 18

   * - Word
     - Name
     - Fields
     - Unit page
   * - 0
     - ``FE_CTRL``
     - ``GAIN`` [7:0], ``OFFSET`` [15:8], ``DECIM`` [17:16]
     - :doc:`units/front_end`
   * - 1 to 15
     - ``FIR_COEF0`` to ``FIR_COEF14``
     - ``COEF`` [9:0], tap k in word 1 + k
     - :doc:`units/front_end`
   * - 16
     - ``NCO_PERIOD``
     - ``PERIOD`` [23:0], nominal bit period T_nom in samples at the decimated rate, 5
       integer and 19 fraction bits, used at or above 1/0.985
     - :doc:`units/interp`
   * - 17
     - ``SYNC_RUNS``
     - ``ACQ_RUN_A`` [4:0], ``ACQ_RUN_B`` [12:8], ``ACQ_RUN_TOL`` [17:16],
       ``ACQ_RUN_OFFSET`` [29:24]
     - :doc:`units/framer`
   * - 18
     - ``DETECT_CTRL``
     - ``TARGET`` [0] with 0 for PR(a,b,a) and 1 for PR(a,b,b,a), ``RLL`` [1] with 0 for
       d = 1 and 1 for d = 2, ``RLL_ENABLE`` [2], ``DETECTOR`` [3] with 0 for the
       threshold detector and 1 for the Viterbi detector, ``LIMIT_EQ_BYPASS`` [4]
     - :doc:`units/detect`
   * - 19
     - ``PR_LEVELS``
     - ``LEVEL_A`` [8:0], ``LEVEL_B`` [24:16]
     - :doc:`units/detect`
   * - 20
     - ``TL_GAIN``
     - ``KP_ACQ`` [4:0], ``KI_ACQ`` [12:8], ``KP_TRACK`` [20:16] (clamped),
       ``KI_TRACK`` [28:24]
     - :doc:`units/timing_loop`
   * - 21
     - ``TL_FD1``
     - ``RUN_MIN`` [4:0], ``RUN_MAX`` [12:8], ``FD1_SHIFT`` [20:16],
       ``FD1_WINDOW`` [31:24]
     - :doc:`units/timing_loop`
   * - 22
     - ``TL_FD2``
     - ``FD2_RANGE`` [11:0], ``FD2_SHIFT`` [28:24]
     - :doc:`units/timing_loop`
   * - 23
     - ``TL_LOCK``
     - ``FREQ_LOCK_WORDS`` [7:0], ``PHASE_LOCK_LEVEL`` [15:8],
       ``PHASE_LOCK_WORDS`` [23:16]
     - :doc:`units/timing_loop`
   * - 24
     - ``TL_HOLD``
     - ``HOLD_LIMIT`` [15:0], ``FRAME_RECIP`` [31:16]
     - :doc:`units/timing_loop`
   * - 25
     - ``TL_LOSS``
     - ``LOSS_VIOL_LIMIT`` [7:0], ``LOSS_WINDOW`` [15:8], ``LOSS_PHASE_LEVEL`` [23:16], all
       clamped
     - :doc:`units/timing_loop`
   * - 26
     - ``TL_ACQ``
     - ``ACQ_TIMEOUT`` [15:0] (clamped), in bits
     - :doc:`units/timing_loop`
   * - 28
     - ``SYNC_PATTERN``
     - ``PATTERN`` [31:0]
     - :doc:`units/framer`
   * - 29
     - ``SYNC_MASK``
     - ``MASK`` [31:0]
     - :doc:`units/framer`
   * - 30
     - ``FRAMER_CTRL``
     - ``SYNC_LEN`` [5:0], ``TOLERANCE`` [11:8], ``WINDOW`` [23:16],
       ``MISS_LIMIT`` [27:24]
     - :doc:`units/framer`
   * - 31
     - ``FRAME_LEN``
     - ``FRAME_LEN`` [15:0]
     - :doc:`units/framer`
   * - 32
     - ``ASYM_CTRL``
     - ``BASELINE_SHIFT`` [4:0] (clamped), ``CROSS_SHIFT`` [12:8] (clamped),
       ``LIMIT_LEVEL`` [25:16]
     - :doc:`units/asym`
   * - 33
     - ``LIMIT_EQ``
     - ``BOOST`` [9:0]
     - :doc:`units/asym`
   * - 34
     - ``EQ_CTRL``
     - ``MU_SHIFT`` [4:0] (clamped), ``LEAK_SHIFT`` [12:8]
     - :doc:`units/adeq`
   * - 35 to 45
     - ``EQ_TAP0`` to ``EQ_TAP10``
     - ``TAP_INIT`` [9:0], tap k in word 35 + k
     - :doc:`units/adeq`
   * - 46
     - ``VIT_CTRL``
     - ``THRESHOLD`` [7:0]
     - :doc:`units/viterbi`
   * - 48
     - ``DEF_ENV``
     - ``ATTACK_SHIFT`` [4:0], ``DECAY_SHIFT`` [12:8] (clamped)
     - :doc:`units/defect`
   * - 49
     - ``DEF_LEVEL``
     - ``DROPOUT_LEVEL`` [9:0] (clamped), ``BRIGHT_LEVEL`` [25:16] (clamped)
     - :doc:`units/defect`
   * - 50
     - ``DEF_GUARD``
     - ``PRE_GUARD`` [7:0] and ``POST_GUARD`` [19:8], both clamped
     - :doc:`units/defect`
   * - 51
     - ``ASYM_ACQ``
     - ``BASELINE_ACQ_SHIFT`` [4:0], ``BASELINE_ACQ_WORDS`` [15:8]
     - :doc:`units/asym`
   * - 52
     - ``LQC_CTRL``
     - ``WINDOW_SHIFT`` [2:0] (clamped), ``SETTLE_WINDOWS`` [11:8] (clamped),
       ``VIOL_LIMIT`` [23:16]
     - :doc:`units/lqc`
   * - 53
     - ``LQC_LIMIT``
     - ``MEAN_LIMIT`` [7:0], ``MSQ_LIMIT`` [15:8], ``PHASE_LIMIT`` [23:16], all clamped
     - :doc:`units/lqc`
   * - 54
     - ``DEF_HYST``
     - ``DROPOUT_HYST`` [9:0], ``BRIGHT_HYST`` [25:16], both clamped
     - :doc:`units/defect`

Recommended entries
~~~~~~~~~~~~~~~~~~~

The measured results in the README were taken with the entries below. ``DECIM``,
``NCO_PERIOD`` and ``FRAME_LEN`` follow :doc:`datapath` (Supported formats and rates),
and the timing loop, baseline shifts, acquisition run pair, equalizer, defect detector
and lock-quality check take the recommended values of their unit pages. FIR taps 3 to 14
are 0. ``DETECT_CTRL`` selects the threshold detector with ``RLL_ENABLE`` set and the
limit equalizer bypassed. The figures with the Viterbi detector selected set ``DETECTOR`` as
well (0x1F and 0x1C), and the scenarios that program other values are listed in
:doc:`test_plan` (Mode tables of the tests).

.. list-table::
   :header-rows: 1
   :widths: 12 8 10 8 8 7 11 11 10 8 7

   * - Rows
     - ``GAIN``, ``OFFSET``
     - ``FIR_COEF0`` to ``FIR_COEF2``
     - ``DETECT_CTRL``
     - ``LEVEL_A``, ``LEVEL_B``
     - ``THRESHOLD``
     - ``SYNC_PATTERN``
     - ``SYNC_MASK``
     - ``SYNC_LEN``, ``TOLERANCE``, ``WINDOW``, ``MISS_LIMIT``
     - ``LIMIT_LEVEL``, ``BOOST``
     - ``BASELINE_ACQ_SHIFT``, ``BASELINE_ACQ_WORDS``
   * - CD1
     - 64, 0
     - 64, 128, 64
     - 0x17
     - 60, 150
     - 32
     - 0x0040_0801
     - 0x00FF_FFFF
     - 24, 0, 4, 3
     - 200, 0
     - 4, 64
   * - CD8, CD24
     - 64, 0
     - 0, 256, 0
     - 0x17
     - 60, 150
     - 32
     - 0x0040_0801
     - 0x00FF_FFFF
     - 24, 0, 4, 3
     - 200, 0
     - 4, 64
   * - DVD1, DVD4, DVD8
     - 64, 0
     - 0, 256, 0
     - 0x17
     - 60, 150
     - 32
     - 0x8880_0211
     - 0xFFFF_FFFF
     - 32, 0, 4, 3
     - 200, 0
     - 4, 64
   * - BD1, BD2, BD4, ARC
     - 64, 0
     - 0, 256, 0
     - 0x14
     - 100, 200
     - 32
     - 0x9120_1009
     - 0xFFFF_FFFF
     - 32, 1, 4, 3
     - 200, 0
     - 4, 64

The defect levels and the limits of the timing loop and the lock-quality check are
absolute sample values, so they hold only near the signal amplitude they were set for.
Software must keep the signal inside that range with ``GAIN``. At ``GAIN`` 64 the
channel model's signal puts long runs at about +/-256 sample units. On the model every
stream met its lock and defect targets from ``GAIN`` 60 to 68, which puts long runs at
about +/-240 to +/-272 units, and that is the amplitude range we state. At 72 and 76 the
ARC ``lock`` stream with seed 31 locked at 4,728 and 4,710 bits, further out more streams
locked late or never, and from 32 down every bit was erased. No stream sent an unflagged
wrong bit at any of the values tried (0, 16, 32, 48, 56, 60 to 80 in steps of 4, 96, 128,
200 and 255). These are the 12,000-bit ``lock`` and ``dropout`` streams of CD8, DVD8, BD4
and ARC with seeds 30 and 31, run with ``dv/model/sweep_field.py --field fe__gain``
(``BRIGHT_LEVEL`` 128 on the dropout streams).

Mode switching
--------------

The datapath runs from working copies of one mode entry, the active one
(``MODE_STATUS.ACTIVE_MODE``). Software prepares another entry, selects it with
``MODE_CTRL.NEXT_MODE`` and then starts a switch in one of two ways.

A frame-boundary switch is started by writing 1 to ``ARM_FRAME``. ``MODE_STATUS.ARMED``
goes high. The framer waits until it is framed, picks the start of a coming frame and
passes the request down the datapath. ``IN_FLIGHT`` is high from shortly after that
request until ``ARMED`` falls, and it is never high while ``ARMED`` is low. When the tagged
word leaves the framer, ``ACTIVE_MODE`` takes the value of ``NEXT_MODE``, ``ARMED`` falls
and ``IRQ_STATUS.SWITCH_DONE`` is set. For example, in a switch from entry 0 to entry 1,
``MODE_STATUS`` reads 0x100 while the framer waits, 0x300 while the tagged word travels
and 0x001 once the switch is done. The stream loses and repeats no bit across the
boundary. Because the decimation cannot change under a running stream, the pending entry
must have the same ``DECIM`` as the active one.

A command switch is started by writing 1 to ``SWITCH_NOW``. Every unit loads the pending
entry in the clock after the write, ``ACTIVE_MODE`` takes the value of ``NEXT_MODE`` one
clock later, and the timing loop restarts acquisition. Words in flight are not flagged by
the registers, and the units state what a command switch does to their output.

Both kinds of switch are refused when the selected entry breaks a joint safe-setting rule
(see `Safe settings`_).

In a write to ``MODE_CTRL``, ``NEXT_MODE`` is updated first and a command bit in the same
write acts on the new value. For example, writing 0x0000_0102 selects entry 2 and arms a
frame-boundary switch to it.

Safe settings
-------------

No setting may let a wrong bit that noise does not explain leave without a flag. The
registers enforce this in two ways. A field that is unsafe on its own is clamped when it
is written, and a mode entry whose fields are unsafe only together is refused when it is
about to become active.

Clamps
~~~~~~

A write to a mode word is merged first: the bytes selected by ``pstrb_i`` take the write
data, the others keep the stored value, and bits outside the word's fields are dropped.
Each clamped field of the merged word is then limited to its range, and the limited value
is stored and reads back. For example, writing 0x0000_0A03 to ``EQ_CTRL`` stores and reads
0x0000_0A08. A write whose strobes leave a field's bytes out keeps that field as stored.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - Field
     - Lowest
     - Highest
     - Note
   * - ``EQ_CTRL.MU_SHIFT``
     - 8
     - 31
     - ``EQ_MU_SHIFT_MIN``
   * - ``DEF_ENV.DECAY_SHIFT``
     - 0
     - 2
     - ``DEF_DECAY_SHIFT_MAX``
   * - ``DEF_LEVEL.DROPOUT_LEVEL``
     - 144
     - 1023
     - ``DEF_DROPOUT_LEVEL_MIN``
   * - ``DEF_LEVEL.BRIGHT_LEVEL``
     - 50
     - 225
     - Compared as a signed 10-bit value, so 0 and every negative value store 50
       (``DEF_BRIGHT_LEVEL_MIN``, ``DEF_BRIGHT_LEVEL_MAX``)
   * - ``DEF_GUARD.PRE_GUARD``
     - 56
     - 255
     - ``DEF_PRE_GUARD_MIN``. The defect detector uses at most 60.
   * - ``DEF_GUARD.POST_GUARD``
     - 64
     - 4095
     - ``DEF_POST_GUARD_MIN``
   * - ``TL_GAIN.KP_TRACK``
     - 0
     - 14
     - ``TL_KP_TRACK_MAX``
   * - ``TL_LOSS.LOSS_VIOL_LIMIT``
     - 0
     - 16
     - ``TL_LOSS_VIOL_LIMIT_MAX``
   * - ``TL_LOSS.LOSS_WINDOW``
     - 0
     - 64
     - ``TL_LOSS_WINDOW_MAX``
   * - ``TL_LOSS.LOSS_PHASE_LEVEL``
     - 0
     - 40
     - ``TL_LOSS_PHASE_LEVEL_MAX``
   * - ``DEF_HYST.DROPOUT_HYST``
     - 96
     - 1023
     - ``DEF_DROPOUT_HYST_MIN``
   * - ``DEF_HYST.BRIGHT_HYST``
     - 64
     - 1023
     - ``DEF_BRIGHT_HYST_MIN``
   * - ``LQC_CTRL.WINDOW_SHIFT``
     - 3
     - 5
     - ``LQC_WINDOW_SHIFT_MIN``, ``LQC_WINDOW_SHIFT_MAX``
   * - ``LQC_CTRL.SETTLE_WINDOWS``
     - 1
     - 15
     - ``LQC_SETTLE_MIN``
   * - ``LQC_LIMIT.MEAN_LIMIT``
     - 1
     - 12
     - ``LQC_MEAN_LIMIT_MAX``
   * - ``LQC_LIMIT.MSQ_LIMIT``
     - 1
     - 255
     - ``LQC_MSQ_LIMIT_MAX``
   * - ``LQC_LIMIT.PHASE_LIMIT``
     - 1
     - 64
     - ``LQC_PHASE_LIMIT_MAX``
   * - ``ASYM_CTRL.BASELINE_SHIFT``
     - 8
     - 31
     - 0 is kept and turns the digital-sum term off, 1 to 7 store 8
       (``ASYM_BASELINE_SHIFT_MIN``)
   * - ``ASYM_CTRL.CROSS_SHIFT``
     - 6
     - 8
     - ``ASYM_CROSS_SHIFT_MIN``, ``ASYM_CROSS_SHIFT_MAX``
   * - ``TL_ACQ.ACQ_TIMEOUT``
     - 4096
     - 65535
     - ``ACQ_TIMEOUT_MIN``

The names are the constants of ``sw_pkg``. A value below the lowest stores the lowest and
a value above the highest stores the highest, with the one exception of
``BASELINE_SHIFT`` 0. For example, writing 0x00C8_0002 to ``ASYM_CTRL`` stores and reads
0x00C8_0608, and writing 0x0000_1F00 stores 0x0000_0800. Because ``CROSS_SHIFT`` is never
0, a mode entry cannot turn the baseline loop off. Software that needs the baseline to
stand still sets the freeze bit ``ADAPT_CTRL.BASELINE``.

Joint rules
~~~~~~~~~~~

An entry is safe when all three rules hold on its stored (clamped) fields. With
L = min(``SYNC_LEN``, 32), and with the peak P = 2 ``LEVEL_A`` + ``LEVEL_B`` for
PR(a,b,a) (``TARGET`` 0) and P = 2 ``LEVEL_A`` + 2 ``LEVEL_B`` for PR(a,b,b,a):

1. popcount(``SYNC_MASK`` & (2^L - 1)) >= 8 x (``TOLERANCE`` + 1);
2. ``VIOL_LIMIT`` <= 2^``WINDOW_SHIFT``;
3. when ``DETECTOR`` is 1, ``LEVEL_B`` >= ``LEVEL_A`` and 128 <= P <= 511
   (``VIT_PEAK_MIN``, ``VIT_PEAK_MAX``).

Rule 1 asks for at least eight care bits for every error that the correlators tolerate.
For example, a 24-bit CD sync with all 24 care bits takes a ``TOLERANCE`` of 0 to 2, and
12 care bits allow only 0. Rule 2 keeps the violation limit within one violation per word
of the window. Rule 3 keeps the Viterbi target inside the level range and well above the
resolution of the branch metric. For example, the recommended a = 60 and b = 150 give
P = 420 on PR(a,b,b,a), and a = 100 and b = 200 give P = 400 on PR(a,b,a). With a = 60 on
PR(a,b,b,a), ``LEVEL_B`` may be 60 to 195. The threshold detector never reads the levels
in a decision, so rule 3 does not apply to it.

The rules are checked on the entry that would become active, in three writes:

.. list-table::
   :header-rows: 1
   :widths: 40 22 38

   * - Write
     - Entry checked
     - When the entry is not safe
   * - ``MODE_CTRL`` with ``ARM_FRAME``
     - the new ``NEXT_MODE``
     - ``PSLVERR``, ``ARMED`` stays 0
   * - ``MODE_CTRL`` with ``SWITCH_NOW``
     - the new ``NEXT_MODE``
     - ``PSLVERR``, no unit loads and ``ACTIVE_MODE`` is kept
   * - ``CTRL`` that clears ``DP_RESET`` (with byte 0 enabled, ``DP_RESET`` 1 before)
     - ``ACTIVE_MODE``
     - ``PSLVERR``, ``DP_RESET`` stays 1 and no unit loads

A write refused by a joint rule has no effect, ``NEXT_MODE`` included, except that
``IRQ_STATUS.CFG_REFUSED`` is set at the end of its access phase. The joint rules are
checked last. A write already refused by a mode-switch rule (see `Requests that meet`_)
answers ``PSLVERR`` without setting ``CFG_REFUSED``, and a ``MODE_CTRL`` write with neither
command bit is never checked. The reset load of entry 0 is not checked, and the reset
values above are safe.

Writes to an entry are always accepted, safe or not, so software can build an entry word
by word in any order. Only a load of the entry is refused. Note that a write to the
active entry changes nothing in the datapath until the next load, which is checked.

Each entry keeps a safe flag, which the registers compute from the words of the entry as
they will be stored and update in the same clock edge as the word written. The checks read
that flag, so an arm in the first transfer after a write to the pending entry, or in any
later one, sees the entry as written.

For example, with entry 1 at its reset values, writing 0x0000_0310 (``SYNC_LEN`` 16,
``TOLERANCE`` 3) to its ``FRAMER_CTRL`` leaves 16 care bits against the 32 needed. The
next transfer, writing 0x0000_0101 to ``MODE_CTRL``, answers ``PSLVERR`` and sets
``CFG_REFUSED``. After writing 0x0000_0110 (``TOLERANCE`` 1) the same arm is accepted.

Safe regions
~~~~~~~~~~~~

Every field that can cause an unflagged wrong bit is listed here with its safe region and
the response outside it. "Check" means that the lock-quality check (see
:doc:`units/lqc`) or the framing confirmation erases the bits that the setting corrupts.

.. list-table::
   :header-rows: 1
   :widths: 24 18 40 18

   * - Field
     - Safe region
     - Reason
     - Response
   * - ``EQ_CTRL.MU_SHIFT``
     - 8 and above
     - A larger step drives the taps to their limits within a few frames. The Viterbi
       detector then decides almost every bit wrong while the timing loop stays in
       ``TRACK`` on the threshold decisions (:doc:`units/adeq`). At 7 the taps still
       follow the noise on a channel of ideal PR(a,b,a) pulses with levels 64 and 128
       (BD4 from 2 %, 1 code RMS of noise), and some frames leave with unflagged wrong
       bits. The channel generator does not make such pulses, so that run cannot be
       repeated from the repository. On the generator's ``vit_lock`` and ``vit_noisy``
       streams of BD4 (``sweep_field.py``, seeds 30 and 31, clamp switched off), 4 and 5
       never locked, 6 locked at 4,866 to 11,518 bits with 99 % or more of the bits
       erased, and 7 ran like 8.
     - clamped
   * - ``DEF_ENV.DECAY_SHIFT``
     - 0 to 2
     - At 3 a defect can take 83 bits to be seen, more than the largest pre-guard of 60
       reaches back, so its first bits would leave in error (:doc:`units/defect`).
     - clamped
   * - ``DEF_LEVEL.DROPOUT_LEVEL``
     - 144 and above
     - The envelope amplitude inside a dropout stays at about 120 to 180 at the operating
       point, so a lower level sees a dropout late or never. Note that dropouts cannot
       be turned off with 0. The level also sets the quiet band of the word test
       (Q = ``DROPOUT_LEVEL`` - 128 sample units per sample). At 128 or below the quiet
       test is off and dropouts shorter than about 24 bits pass unflagged. At the lowest
       stored level of 144 the band is 16 units wide (:doc:`units/defect`, Word test).
     - clamped
   * - ``DEF_LEVEL.BRIGHT_LEVEL``
     - 50 to 225
     - Above 225 a bright defect is seen after the pre-guard and its first bits leave in
       error. Below 50 ordinary data crosses the level (:doc:`units/defect`). Note that
       bright defects cannot be turned off with 0.
     - clamped
   * - ``DEF_GUARD.PRE_GUARD``
     - 56 and above
     - The detector may see a defect up to 39 bits after its first bit, and the bits
       just ahead of it can be decided wrong as well. A shorter pre-guard leaves them
       unflagged.
     - clamped
   * - ``DEF_GUARD.POST_GUARD``
     - 64 and above
     - Bits shortly after a defect can still be decided wrong. With no post-guard a
       bright defect of 150 to 300 bits can leave one or two wrong bits
       85 to 100 bits after its end on a channel of ideal PR pulses at 0.5 code RMS of
       noise. The post-guard counts from the end the detector sees, which lies after
       the real end, so 64 covers them. As for ``MU_SHIFT``, that channel is not in the
       repository. On the generator's ``bright`` streams of CD24, DVD8, ARC and BD4
       (``sweep_field.py``, seeds 30 to 37, clamp switched off), post-guards of 0, 32 and
       64 left no unflagged wrong bit.
     - clamped
   * - ``TL_GAIN.KP_TRACK``
     - 14 and below
     - A larger proportional gain in ``TRACK`` makes the loop follow noise. From 16 the
       model's CD1 streams at 0.5 code RMS of noise leave wrong bits in ``TRACK`` without
       a flag (``make test-top_tl_unsafe_CD1`` writes 17). The clamp keeps one step below
       the largest value that showed no such bit.
     - clamped
   * - ``TL_LOSS.LOSS_VIOL_LIMIT``, ``LOSS_WINDOW``, ``LOSS_PHASE_LEVEL``
     - 16, 64 and 40 and below
     - The loss test is the only way out of ``TRACK`` for a loop that slips. A slip level
       above the phase detector's peak (about 44 LSBs on the archive row, 70 on CD)
       never sees a big error, and a longer window or a higher violation limit keeps a
       slipping loop in ``TRACK`` for hundreds of bits. The limits are the largest
       recommended values (:doc:`units/timing_loop`).
     - clamped
   * - ``DEF_HYST.DROPOUT_HYST``
     - 96 and above
     - Inside a dropout the envelope amplitude rises up to about 125 sample units above its
       median at the operating point. A narrower band lets the flag fall inside the
       dropout, and the bits between two parts of it leave unflagged.
     - clamped
   * - ``DEF_HYST.BRIGHT_HYST``
     - 64 and above
     - Inside a bright defect the bottom envelope dips about 110 sample units below its
       median at the operating point, and a narrower band lets the flag fall, as for
       dropouts.
     - clamped
   * - ``LQC_CTRL.WINDOW_SHIFT``
     - 3 to 5
     - A window is judged after its last word, while its first bits must still be in the
       framer's 72-word delay line to be erased.
     - clamped
   * - ``LQC_CTRL.SETTLE_WINDOWS``
     - 1 to 15
     - With 0 the first window after a relock would leave unjudged.
     - clamped
   * - ``LQC_LIMIT.MEAN_LIMIT``
     - 1 to 12
     - A baseline 20 units off reads a mean crossing value of 12.8 to 33 per transition
       in every window with the threshold detector on the model, and 19 to 33 per lane in
       the Viterbi's branch error until the levels absorb it. Above 12 some of those
       windows pass (:doc:`units/lqc`, Calibration). A limit of 0 fails every window.
     - clamped
   * - ``LQC_LIMIT.MSQ_LIMIT``
     - 1 to 255
     - The test is S2 > 64 x ``MSQ_LIMIT`` x N. Saturated taps read about 34,000 per lane,
       and 255 still fails them. A limit of 0 fails every window. The burst limit scales
       with the field too, and above 240 it passes the DVD4 dropout of 11,559 per lane that
       the recommended 200 catches, which the clamp does not yet prevent.
     - clamped
   * - ``LQC_LIMIT.PHASE_LIMIT``
     - 1 to 64
     - A larger limit passes a loop that tracks noise. A limit of 0 fails every window.
     - clamped
   * - ``TL_ACQ.ACQ_TIMEOUT``
     - 4096 and above
     - A shorter timer fires before stage 2 has seen two syncs of a BD frame (3,864 bits,
       about 3,942 at a 2 % offset). The loop then restarts from the nominal period and
       re-initializes every adaptive loop over and over, and never locks.
     - clamped
   * - ``SYNC_MASK``, ``SYNC_LEN``, ``TOLERANCE``
     - joint rule 1
     - With few care bits a tolerant correlator matches data often (about 0.07 per
       position with 12 care bits and ``TOLERANCE`` 3), and a false match frames the
       stream in the wrong place.
     - refused
   * - ``LQC_CTRL.VIOL_LIMIT``
     - joint rule 2
     - A limit above one violation per word passes a window of misread runs.
     - refused
   * - ``TOLERANCE`` on d = 2 formats
     - 0
     - Legal CD and DVD data lies one transition from their syncs, so a tolerance of 1
       starts framing on data (:doc:`units/framer`).
     - check (framing confirmation)
   * - ``TOLERANCE`` on d = 1 formats
     - 0 or 1
     - Legal BD and archive data lies two transitions from their sync, so a tolerance of
       2 can start framing on data and delay the confirmed framing by several frames
       (:doc:`units/framer`).
     - check (framing confirmation)
   * - ``ASYM_CTRL.BASELINE_SHIFT``
     - 0, or 8 and above
     - A faster digital-sum term follows the running digital sum of the data and moves the
       decisions (:doc:`units/asym`). With 0 the term is off and the crossing term alone
       holds the baseline.
     - clamped
   * - ``ASYM_CTRL.CROSS_SHIFT``
     - 6 to 8
     - With 0 the baseline never takes a DC step, and a relock leaves it off by the step.
       Above 8 the term takes a step of 40 sample units too slowly, and the baseline is
       still 17 to 36 units off at the end of the lock target. Below 6 the loop's own
       noise moves the baseline by up to 11.5 units, which the mean test does not see, and
       below 4 the loop rings or is unstable (:doc:`units/asym`, Choosing the shifts).
     - clamped
   * - ``LEVEL_A``, ``LEVEL_B`` with the Viterbi selected
     - joint rule 3
     - The equalizer is trained to the target and the levels adapt to its output, so the
       branch error stays small even where the target cannot separate the branches. On the
       ``vit_noisy`` streams (12,000 bits, seeds 30 and 31), DVD8 with ``LEVEL_B`` 0 and
       ``LEVEL_A`` 30, 60 and 90 left 10 to 152 unflagged wrong bits in five of six
       streams, BD4 with a peak of 40 or less (a = 0 and b = 20 or 40, a = 5 and b = 10)
       left 4 to 94 in four of six, and peaks above the level range (BD4 a = 200 and
       b = 400, DVD8 a = 120 and b = 200) left 6 to 61 in three of four. None of the 32
       streams at 16 points inside the rule left any. The registers refuse the points
       outside the rule, so these runs of ``sweep_field.py`` were made with the rule
       check (``regs.entry_safe``) switched off in the register model.
     - refused

The fields below have no unsafe value. Each was swept on the bit-true model with
``dv/model/sweep_field.py`` over the values in its row, on 12,000-bit streams of
``gen_case.py`` with seeds 30 and 31 unless the row says otherwise. No run left an
unflagged wrong bit or a slip, and no misframed frame left an unflagged bit. Every
value either ran like the recommended one, or kept the loop out of ``TRACK`` or the check
failing, so the bits stayed erased. "Never locked" below means that the stream had no lock
point and every bit left erased.

The command line takes one integer per field. The FIR coefficients and the initial
equalizer taps are lists, so those runs call the script's ``run`` function instead, as in
the second command:

.. code-block:: sh

   cd dv/model
   python3 sweep_field.py --scenario noisy --row BD4 --seed 30 --bits 12000 \
       --field fe__offset --values -128 -64 -32 0 32 64 127
   python3 -c "import sweep_field; print(sweep_field.run('noisy', 'BD4', 30, 12000, \
       'fe__coef', [0, 64] + [0] * 13))"

The runs above with a clamp or a joint rule switched off (``MU_SHIFT``, ``POST_GUARD``
and ``LEVEL_A``, ``LEVEL_B`` with the Viterbi) call ``run`` in the same way after
replacing ``regs.CLAMPS`` or ``regs.entry_safe`` of the register model.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Reason and runs
   * - ``FE_CTRL.GAIN``
     - At 0, 16 and 32 no ``lock`` or ``dropout`` stream of CD8, DVD8, BD4 and ARC
       locked. At 200 and 255 those of DVD8, BD4 and ARC never locked, and CD8 locked at
       2,068 to 9,211 bits or never, with 89 to 100 % of the bits erased. The values in
       between are under `Recommended entries`_.
   * - ``FE_CTRL.OFFSET``
     - An offset is a DC step, which the baseline loop removes and the mean test sees. On
       the ``noisy`` streams of BD4 and DVD8, -32 and 32 codes locked at 1,235 to 2,362
       bits against 547 to 842 at 0. At 64 DVD8 locked at 2,883 and 2,946 bits, and BD4
       locked at 11,121 bits or never, with every bit erased. At -128, -64 and 127 no
       stream locked.
   * - ``FE_CTRL.DECIM``
     - A rate that does not match ``NCO_PERIOD`` lies far outside the capture range. On
       the ``lock`` streams of CD8, DVD8 and BD4 each of the four codes locked only on its
       own row.
   * - ``FIR_COEF0`` to ``FIR_COEF14``
     - The timing loop takes any delay and the channel bits are transitions, so a shifted
       or inverted response reads as before. On the ``lock`` and ``noisy`` streams of BD4
       and DVD8 the identity moved two taps later and the inverted identity both locked
       like the recommended FIR. All zero, a gain of 1/4, a difference filter
       (256, -256) and alternating extremes never locked. A gain of about 2 (511 on the
       centre tap) locked on DVD8 at 1,370 to 4,202 bits with 76 to 81 % of the bits
       erased, and never on BD4.
   * - ``NCO_PERIOD``
     - A period beyond the capture range never locks. On the ``lock`` streams of CD8,
       DVD8 and BD4, which run 2 % fast, 0.95, 0.98 and 1.02 times the nominal period
       locked like the nominal one. At 0.5, 0.75, 0.9, 1.05, 1.1, 1.5 and 2 times no
       stream locked.
   * - ``DETECT_CTRL.TARGET``
     - The wrong target only moves the sampling phase and the reference, and the check
       erases what that breaks. BD4 on PR(a,b,b,a) and DVD8 and CD24 on PR(a,b,a)
       locked on the ``lock`` and ``noisy`` streams with either detector. With the
       Viterbi selected, BD4's recommended levels on PR(a,b,b,a) give a peak of 600, so
       joint rule 3 refuses that entry, and it was run with a = 60 and b = 150.
   * - ``DETECT_CTRL.RLL``
     - d = 2 on d = 1 data lengthens every 2T run, and the violations keep the loop out
       of ``TRACK``, so BD4 and ARC never locked. d = 1 on d = 2 data only corrects less,
       which the check judges like noise, and DVD8 and CD24 ran as with d = 2 (``lock``
       and ``noisy`` streams).
   * - ``DETECT_CTRL.DETECTOR``
     - Both detectors are normal operation, and the check judges the selected one. BD4,
       DVD8, CD24 and ARC ran with each on the ``lock`` and ``noisy`` streams.
   * - ``LEVEL_A``, ``LEVEL_B`` with the threshold detector
     - The levels reach only the equalizer, whose output the threshold path does not use.
       On the ``lock``, ``noisy`` and ``lqc_dc_step`` streams of BD4 and DVD8, the pairs
       (a, b) of (0, 0), (60, 0), (100, 0), (0, 10), (5, 10), (0, 20) and (120, 200) ran
       like the recommended levels, with more bits erased on DVD8 at (120, 200).
       (200, 400) and (511, 511) locked at 5,903 to 7,531 bits or never, with every bit
       erased.
   * - ``EQ_TAP0`` to ``EQ_TAP10``
     - The taps adapt from their initial values, and a set that cannot converge keeps the
       check failing. With the Viterbi on the ``vit_lock`` and ``vit_noisy`` streams of
       BD4 and DVD8, zero, inverted, doubled (511 on the centre tap), shifted and small
       (16) taps ran like the recommended taps. Alternating extremes ran like them on
       the BD4 ``vit_lock`` stream with seed 30, and the other seven streams locked at
       5,960 to 10,045 bits with 83 to 100 % of the bits erased. Four of those counted 2
       or 3 misframed frames, none of them with an unflagged bit.
   * - ``ASYM_CTRL.LIMIT_LEVEL``, ``LIMIT_EQ.BOOST``
     - With the limit equalizer switched in (``LIMIT_EQ_BYPASS`` 0), levels 0, 64 and
       1023 with boosts of -512, -128, 128 and 511 on the ``lock`` and ``noisy`` streams
       of BD4 and DVD8 ran normally or never locked. The exception was DVD8 at level
       1023 and boost -128, which locked at 8,857 to 11,458 bits with 91 to 100 % of the
       bits erased. One of its streams counted 3 misframed frames, none of them with an
       unflagged bit.
   * - ``ASYM_ACQ``
     - The acquisition phase follows a restart of the baseline, which comes only with a
       relock or a re-init, so its first windows are erased. Shifts of 0, 1, 2, 4 and 31
       with 0, 64 and 255 words ran on the ``lqc_dc_step`` and ``asym_dc_step`` streams
       of ARC, DVD8 and BD4 (20,000 bits, either detector, on ARC with seeds 32 to 37 as
       well). Every stream gave the same figures at all 15 settings, except the ARC
       stream with seed 30, which locks for good only at 10,848 bits. There only the
       baseline's final error changed (3.6 or 5.4 units).
   * - ``DEF_ENV.ATTACK_SHIFT``
     - From 3 on the envelopes cannot follow the data, so the detector flags it as a
       defect and every bit is erased (3, 4, 8 and 31 on the ``dropout`` and ``bright``
       streams of DVD8 and BD4). At 2 DVD8 stays erased and BD4 reads with slightly more
       bits erased, and at 0 both read as at the recommended 1.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Hardware event and a W1C of the same ``IRQ_STATUS`` bit in one clock
     - The bit stays set
   * - Counter event in the clock of a ``CNT_CTRL.CLEAR`` write
     - The counter holds the events of that clock
   * - Any write to ``MODE_CTRL`` while ``ARMED`` is 1
     - ``PSLVERR``, no effect
   * - Write to any word of the entry that ``NEXT_MODE`` selects while ``ARMED`` is 1
     - ``PSLVERR``, no effect. Reads are allowed, and so are writes to the other entries.
   * - ``ARM_FRAME`` to an entry whose ``DECIM`` differs from the active entry's
     - ``PSLVERR``, no effect
   * - ``ARM_FRAME`` and ``SWITCH_NOW`` in one write
     - ``PSLVERR``, no effect
   * - ``ARM_FRAME`` or ``SWITCH_NOW`` to an entry that breaks a joint rule, no other
       rule refusing the write
     - ``PSLVERR``, no effect, ``CFG_REFUSED`` set
   * - A ``MODE_CTRL`` write refused by one of the rules above whose entry also breaks a
       joint rule
     - ``PSLVERR``, no effect, ``CFG_REFUSED`` not set
   * - Write to ``CTRL`` clearing ``DP_RESET`` while the active entry breaks a joint rule
     - ``PSLVERR``, ``DP_RESET`` stays 1, ``CFG_REFUSED`` set
   * - ``ARM_FRAME`` or ``SWITCH_NOW`` in the first transfer after a write to the entry
       it selects
     - Checked against the entry as written
   * - ``ARM_FRAME`` while ``CTRL.DP_RESET`` is 1
     - ``PSLVERR``, no effect
   * - ``SWITCH_NOW`` while ``CTRL.DP_RESET`` is 1
     - ``ACTIVE_MODE`` takes ``NEXT_MODE`` as in a command switch, but no unit is loaded.
       When ``DP_RESET`` is cleared, every unit loads the new active entry.
   * - ``CTRL.DP_RESET`` set while ``ARMED`` is 1, before the front end has passed B
     - The switch is cancelled, ``ARMED`` falls, ``ACTIVE_MODE`` is kept and
       ``IRQ_STATUS.SWITCH_ABORTED`` is set
   * - ``CTRL.DP_RESET`` set while ``ARMED`` is 1, after the front end has passed B
       (the NCO's front-end switch pulse has been given)
     - The switch completes. ``ARMED`` falls, ``ACTIVE_MODE`` takes ``NEXT_MODE``,
       ``IRQ_STATUS.SWITCH_DONE`` is set, and every unit loads the new entry when
       ``DP_RESET`` is cleared
   * - The switch completes in the clock of the write that sets ``DP_RESET``, before the
       front end has passed B
     - The reset wins. The switch is reported aborted and ``ACTIVE_MODE`` is kept.
   * - Read of a wide counter ``_LO`` in a clock where it increments
     - ``_LO`` returns the old value and the snapshot takes the old bits 47:32
   * - Read from the capture window while ``STATE`` is armed or triggered
     - ``PSLVERR``, read data zero. The RAM is not read.
   * - ``ARM`` write and a window read
     - They cannot meet, because each is its own APB transfer. The arming write takes
       effect at the end of its access phase, so the next transfer reading the window
       is refused.
   * - A trigger event in the clock of a ``STOP`` write
     - The stop wins. The capture ends with the words held, ``STATE`` is done and
       ``TRIGGERED`` is not set by that event.
   * - A trigger in the clock of the ``ARM`` write
     - Not taken. Triggers count from the clock after the arming write.
   * - ``ARM`` while a capture runs
     - The capture restarts empty
   * - ``SOFT_TRIGGER`` and ``STOP`` in one write
     - The stop wins, as above
   * - ``ARM`` and ``STOP`` in one write
     - Only the stop acts. It ends a running capture and does nothing in idle or done.
   * - ``ARM`` and ``SOFT_TRIGGER`` in one write
     - The capture arms and the trigger is not taken
   * - ``SOFT_TRIGGER`` in a write that also changes ``PRE_COUNT``
     - The trigger uses the ``PRE_COUNT`` held before the write
   * - A window read whose setup phase falls in the clock of the last capture write
     - ``PSLVERR``, although ``STATE`` is done in the access phase
   * - A write to ``QM_CTRL`` in the clock in which a window completes
     - The window gives no result and both averages restart

Resets
------

``rst_ni`` resets the whole block. While the internal reset is asserted, every output is
low, including ``pready_o``, so an APB transfer started during reset waits. The internal
reset is released at the second rising clock edge after ``rst_ni`` rises. From the first
clock after that release, APB accesses complete normally and the first ADC word is
processed. A transfer whose setup phase fell in reset has its address taken in its first
access clock after the release, which adds one wait state. All registers, mode entries and counters read their reset values, the output
FIFO is empty, and every working copy loads from entry 0 in that first clock.

``CTRL.DP_RESET`` is a soft reset of the datapath alone. While it is 1, the ADC input is
ignored, by the quality monitor's capture of tap 0 as well, and no new word enters the
output FIFO. Words already queued still leave on the
stream under normal AXI handshaking. Registers, mode entries, status, counters,
``IRQ_STATUS`` and ``irq_o`` are untouched, and APB access continues. Setting it cancels a
switch as above. In the clock after the write that clears it, every working copy loads
from the active entry. That write is refused when the active entry is not safe (see
`Safe settings`_). The first word that enters the FIFO after it was cleared carries
the discontinuity flag.

Output FIFO overflow
--------------------

A word produced by the framer while the FIFO already holds 16 words is dropped. This
happens even if a beat leaves in the same clock. The drop is counted in
``CNT_FIFO_OVERFLOW`` and sets ``IRQ_STATUS.FIFO_OVERFLOW``, and both read the new value
from the second clock after the dropped word. The next word accepted after a
drop carries the discontinuity flag. Words queued before the drop are delivered unchanged.
