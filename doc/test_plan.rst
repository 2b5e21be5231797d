Test plan
=========

Stanwood-PRML is verified against one bit-true Python model (:doc:`model`). The model and
every test are written from the specification (:doc:`datapath`, :doc:`interface` and the
unit pages), and expected values always come from the model or from the specification's
own numbers, never from the RTL. Unit testbenches cover each unit's page, and the
top-level testbench in ``dv/tb`` checks the whole block at its ports.

Top-level testbench
-------------------

``tb_sw_prml_top`` drives ``sw_prml_top`` with an 80 MHz clock and starts from random
initial state (``+verilator+rand+reset+2``). It has these parts:

- an APB4 requester whose transfers are queued from C through ``sw_apb_write``,
  ``sw_apb_read`` and ``sw_apb_access``;
- ``sw_tb_dpi.c``, which programs ``config.txt`` through the offsets of
  ``sw/include/sw_prml_regs.h``, and ``sw_tb_regtests.c``, which holds the directed
  register tests;
- an ADC driver that plays ``adc.txt`` one line per clock;
- an AXI4-Stream sink with random ``tready`` (``+ready_pct``, default 70) or a
  ``ready.txt`` file with one 0 or 1 per stream clock;
- a scoreboard that compares every beat (``tdata``, ``tuser``, ``tlast``) with
  ``expect.txt`` in order and reports the first mismatches with the beat number and the
  first differing bit;
- a watchdog that fails the test when no beat arrives for ``+watchdog`` clocks (default
  20,000) after the stream ends, or when the run exceeds ``+max_clocks``;
- concurrent assertions on the ports (see below).

The exported DPI calls only queue transfers, because the simulator does not allow an
exported task to wait on the clock. The clocked driver then runs them in order with zero
idle cycles between them.

The test ends with exactly one line, ``PASS <name>`` or ``FAIL <name> <n> errors``.

Case files and timing
~~~~~~~~~~~~~~~~~~~~~

A case is a directory with ``config.txt``, ``adc.txt``, ``expect.txt`` and optionally
``ready.txt`` and ``truth.txt``, in the formats of :doc:`model`. The testbench writes
``CTRL`` = 1, then every ``MODE`` and ``REG`` line in file order, then ``CTRL`` = 0, all
back to back. Line 0 of ``adc.txt`` is sampled at the first rising edge after the one
that completes the ``CTRL`` = 0 write.

A ``TIMED c REG`` line puts the setup phase of its write on the same rising edge that
samples line c of ``adc.txt``, and the access phase on the next edge, where the register
takes the value. Two timed writes therefore need at least two clocks between them, and
the testbench fails a case whose timed write cannot start on time.

Read-back after every stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every top-level test that plays a stream ends with a read-back (``+reads``). Once the
stream has drained, the testbench reads each line of ``reads.txt`` over APB and compares
the data under the line's mask and ``PSLVERR``. The model writes that file in the same
run that writes ``expect.txt``. It holds the monitor registers (``QM_CTRL``, ``CAP_CTRL``,
``CAP_STATUS``, ``QM_JITTER``, ``QM_MARGIN``, ``QM_STATUS``, the 30 histogram bins and
the capture window), every global counter with ``_LO`` read before ``_HI`` and
``IRQ_STATUS`` unless the case writes it during the stream. A case that does not program
the monitor reads it at its reset settings.

The RTL runs every unit whatever the mode entry selects, so the model does too. The
equalizer, the Viterbi detector and the monitor run in every case, also when the
threshold detector feeds the framer, and ``QM_MARGIN`` and ``CNT_VIT_DIS`` are compared in
every stream. This roughly doubles the model's share of a test (``top_bd4_clean`` takes
11 s instead of 5 s on one core).

Two rules of the specification show up only in the read-back, and the model follows
both. The defect detector's output is a register, so the word on it in the first clock of
a soft reset still reaches the monitor, which is outside the soft reset, while the framer
ignores it. It can close runs in the histograms (``top_soft_reset``,
``top_vit_soft_reset``). ``clip_o`` is registered too, so the clips of the last ADC word
of a stream are counted one clock after it (``top_full_scale``, whose last word holds
four pinned codes).

Port checks
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - Rule
   * - ``axis_hold_a``
     - While ``tvalid`` is high and ``tready`` low, ``tvalid``, ``tdata``, ``tuser`` and
       ``tlast`` hold in the next clock
   * - ``axis_known_a``, ``apb_known_a``
     - Outputs are never X out of reset (payload only while ``tvalid``, APB response only
       in the access phase)
   * - ``apb_idle_zero_a``
     - ``prdata_o`` and ``pslverr_o`` are zero outside the access phase
   * - ``apb_ready_a``
     - ``pready_o`` is high out of reset
   * - ``axis_count_a``
     - A word without ``tlast`` carries a count of 32
   * - Reset outputs
     - Every output, ``pready_o`` included, is low from ``rst_ni`` falling until the
       second rising edge after it rises

One internal check is bound into ``sw_prml_top`` as well. ``HoldExitAfterDefect_A``
(``sw_hold_exit_check.sv``) holds the timing loop to its HOLD exit bound after every
defect, as stated in :doc:`units/timing_loop` and proved by ``hold_exit``.

Unit testbenches
----------------

The file-driven unit testbenches include ``dv/units/common/sw_unit_tb.svh`` in their module
body. It opens the vectors named by ``+stim`` and ``+expect`` (or the case file of
``+cases``), reads one line of each per clock, compares with ``check``, stops the run past
``+max_clocks`` and prints the single ``PASS`` or ``FAIL`` line. A short line in either file
and an expected file longer than the stimulus are errors. The generators read case files and
write the vectors through ``dv/units/common/unit_vectors.py``.

Tests
-----

Every test below runs with ``make test-<name>`` from the repository root and is part of
``make test`` unless marked otherwise. Generated cases are written to ``build/top/<name>``
by ``dv/model/gen_case.py`` with the seed shown.

Register tests
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Name
     - What it checks
     - Pass rule
   * - ``top_reg_reset``
     - Reset value of every global register and every mapped mode word, the writable bits
       of every mode word, and reset values again after a second ``rst_ni``
     - every read as expected
   * - ``top_reg_first_access``
     - A transfer whose setup phase is on the first edge after ``rst_ni`` rises (it waits
       for ``pready_o``), and transfers starting one, two and three clocks later
     - every transfer completes with the right data
   * - ``top_reg_errors``
     - ``PSLVERR`` with zero read data for unmapped globals, reserved mode words, the
       quality monitor range, the capture window, addresses above it, misaligned
       addresses and writes to read-only registers, each without effect. Byte strobes,
       ignored ``pprot_i`` and command registers reading zero.
     - every response as expected
   * - ``top_reg_switch_rules``
     - Arming without a stream, ``PSLVERR`` for ``MODE_CTRL`` and pending-entry writes
       while armed, cancel by ``DP_RESET``, ``ARM_FRAME`` refused under ``DP_RESET``,
       ``SWITCH_NOW`` under ``DP_RESET``, arming across ``DECIM``, arm and command in one
       write, command switch
     - every response and ``MODE_STATUS`` as expected
   * - ``top_reg_irq_w1c``
     - ``SWITCH_ABORTED`` status and ``irq_o`` through enable, W1C of zero, of other bits
       and with the byte disabled, the soft reset leaving status and ``irq_o`` alone, and
       a clear
     - every read and ``irq_o`` sample as expected

Mode tables of the tests
~~~~~~~~~~~~~~~~~~~~~~~~

Every generated case starts from the mode entries of ``dv/model/sw_model/formats.py``.
They hold the recommended settings of the unit pages for every row, and the example
tables of ``sw_prml_regs.h`` must hold the same values. The fields that are equal on
every row are these:

.. list-table::
   :header-rows: 1
   :widths: 34 16 20 30

   * - Field
     - Value
     - Word
     - Source
   * - ``BASELINE_SHIFT``, ``CROSS_SHIFT``
     - 8, 7
     - ``ASYM_CTRL`` 0x00C8_0708
     - :doc:`units/asym`
   * - ``BASELINE_ACQ_SHIFT``, ``BASELINE_ACQ_WORDS``
     - 4, 64
     - ``ASYM_ACQ`` 0x0000_4004
     - no page value yet
   * - ``MU_SHIFT``, ``LEAK_SHIFT``
     - 10, 16
     - ``EQ_CTRL`` 0x0000_100A
     - :doc:`units/adeq`
   * - ``ATTACK_SHIFT``, ``DECAY_SHIFT``
     - 1, 2
     - ``DEF_ENV`` 0x0000_0201
     - :doc:`units/defect`
   * - ``DROPOUT_LEVEL``, ``BRIGHT_LEVEL``
     - 120, 128
     - ``DEF_LEVEL`` 0x0080_0078
     - :doc:`units/defect`
   * - ``PRE_GUARD``, ``POST_GUARD``
     - 32, 64
     - ``DEF_GUARD`` 0x0000_4020
     - :doc:`units/defect`
   * - ``WINDOW_SHIFT``, ``SETTLE_WINDOWS``, ``VIOL_LIMIT``
     - 4, 2, 8
     - ``LQC_CTRL`` 0x0008_0204
     - no page value yet
   * - ``MEAN_LIMIT``, ``MSQ_LIMIT``, ``PHASE_LIMIT``
     - 8, 64, 64
     - ``LQC_LIMIT`` 0x0040_4008
     - no page value yet

The baseline acquisition and lock-quality values lie inside the clamps and joint rules of
:doc:`interface` but have not been tuned on streams. They take no effect on the RTL of this
release, which has no lock-quality check yet.

A test of another setting programs it in its own scenario and leaves the tables alone:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Scenarios
     - Fields programmed
   * - ``asym_*`` except ``asym_*_cross``, and ``asym_*_shift<s>``
     - ``BASELINE_SHIFT`` 2 or s with ``CROSS_SHIFT`` 0
   * - ``asym_*_cross``
     - ``BASELINE_SHIFT`` 8, ``CROSS_SHIFT`` 7
   * - ``clean_frames``
     - ``BASELINE_SHIFT`` 0, ``CROSS_SHIFT`` 0
   * - ``adapt_limits``
     - ``BASELINE_SHIFT`` 1, ``CROSS_SHIFT`` 0 and the equalizer and Viterbi fields at
       their limits (``MU_SHIFT`` 0, which the registers store as 7)
   * - ``dropout``, ``bright`` and the other defect scenarios
     - the defect page's values with ``BRIGHT_LEVEL`` 200

With these tables every top-level stream of ``make test`` matched the model on the RTL,
beat for beat and in its read-back. Against the previous tables (``BASELINE_SHIFT`` 10,
``CROSS_SHIFT`` 0, ``ATTACK_SHIFT`` 2, ``DECAY_SHIFT`` 8, ``DROPOUT_LEVEL`` 80,
``BRIGHT_LEVEL`` 300) the expected beats changed in the streams with pinned codes or
defects and in ``top_switch_command``, but no measured figure changed except the corner
counts of the NCO cases (still above their targets) and one beat fewer in ``top_pinned``.
Every known failure fails with the figures listed for it.

Register model
~~~~~~~~~~~~~~

``dv/model/tests/test_regs.py`` (part of ``make model``) checks the register model against
the safe-setting rules of :doc:`interface`: the clamp of every clamped field, with
``BRIGHT_LEVEL`` compared as a signed value, the page's ``EQ_CTRL`` example, a strobed
write that leaves a clamped field alone, the reset values of every entry, the joint rules
at ``ARM_FRAME``, at ``SWITCH_NOW`` and at the write that clears ``DP_RESET``, the page's
``FRAMER_CTRL`` example, a write refused by a switch rule that leaves ``CFG_REFUSED`` clear,
and the new ``STATUS`` bits, counters and interrupt bits. One case runs the top model on an
entry with 8 care bits at ``TOLERANCE`` 1, whose refused release keeps the datapath in
reset, so no beat leaves.

Stream tests
~~~~~~~~~~~~

Each stream test passes when every beat matches ``expect.txt`` in order, no beat is extra
or missing, no port check fires and the read-back matches the model (see `Read-back after
every stream`_).

.. list-table::
   :header-rows: 1
   :widths: 24 12 14 50

   * - Name
     - Row
     - Scenario
     - What it covers
   * - ``top_cd8_clean``
     - CD8
     - clean
     - d = 2, PR(a,b,b,a), D = 8
   * - ``top_cd24_noisy``
     - CD24
     - noisy
     - d = 2, D = 2, with noise
   * - ``top_dvd1_noisy``
     - DVD1
     - noisy
     - d = 2, D = 8, with noise
   * - ``top_dvd4_clean``
     - DVD4
     - clean
     - d = 2, D = 2
   * - ``top_dvd8_noisy``
     - DVD8
     - noisy
     - d = 2, D = 1, with noise
   * - ``top_bd1_clean``
     - BD1
     - clean
     - d = 1, PR(a,b,a), D = 4
   * - ``top_bd2_noisy``
     - BD2
     - noisy
     - d = 1, D = 2, with noise
   * - ``top_bd4_clean``
     - BD4
     - clean
     - d = 1, D = 1
   * - ``top_arc_noisy``
     - ARC
     - noisy
     - d = 1 at the top rate
   * - ``top_pinned``
     - BD4
     - pinned
     - single ADC codes pinned at 0 and 255 in a noisy stream
   * - ``top_bubbles``
     - DVD8
     - gaps
     - ADC bubbles
   * - ``top_backpressure``
     - ARC
     - clean
     - ``tready`` high 30 % of the time
   * - ``top_overflow``
     - ARC
     - overflow
     - ``ready.txt`` stalls the stream long enough to drop words, then the
       discontinuity flag
   * - ``top_soft_reset``
     - BD4
     - soft_reset
     - ``CTRL.DP_RESET`` set and cleared in mid-stream under backpressure
   * - ``top_reset_traffic``
     - BD4, DVD8
     - clean
     - ``rst_ni`` at stream clock 2,500, then a fresh DVD8 case. Beats before the reset
       must match a prefix of the first case.
   * - ``top_switch_frame``
     - DVD4
     - switch_frame
     - frame-boundary switch to another rate at the same D, armed late in a frame
   * - ``top_switch_target``
     - BD2
     - switch_target
     - frame-boundary switch from PR(a,b,a) to PR(a,b,b,a) and d = 1 to d = 2
   * - ``top_switch_command``
     - BD4
     - switch_command
     - command switch under traffic
   * - ``top_switch_soft_reset``
     - DVD4
     - switch_soft_reset
     - soft reset while a frame-boundary switch is in flight
   * - ``top_sync_miss``
     - DVD8
     - sync_miss
     - one sync damaged past the tolerance, so the flywheel inserts it
   * - ``top_slip_early``
     - BD4
     - slip_early
     - one channel bit missing from a frame, so the next sync comes one bit early
   * - ``top_slip_late``
     - BD4
     - slip_late
     - one extra channel bit in a frame, so the next sync comes one bit late
   * - ``top_random_21`` to ``top_random_23``
     - random
     - random
     - random row and impairments from the seed
   * - ``top_full_scale``
     - BD4
     - committed
     - ADC codes only 0 or 255, with long stretches pinned high and low. The case is in
       ``dv/tests/cases/top/full_scale`` and the model writes its ``expect.txt`` at test
       time.

NCO cases
~~~~~~~~~

These tests aim at the cases of the NCO review. Each one is checked beat for beat
against the model, and then ``dv/model/check_case.py`` measures the model's beats against
``truth.txt``. It counts the bits lost or repeated within 256 bits of each switch, and
it fails the case when the model run did not reach the corner the test is meant for
(:doc:`model`, Test cases). Every case has targets of no silent error, no slip and no
frame off a transmitted frame start, and the switch cases also of no lost and no
repeated bit.

.. list-table::
   :header-rows: 1
   :widths: 26 12 18 44

   * - Name
     - Row
     - Scenario, seed
     - What it covers
   * - ``top_kick_behind_ARC``
     - ARC
     - kick, 31
     - a negative kick moves the next instant before the start of the word, at the top
       rate, and that instant is interpolated from the word before
   * - ``top_kick_behind_CD1``
     - CD1
     - kick, 32
     - the same at CD 1x with D = 8
   * - ``top_switch_ratio``
     - CD2 to DVD1
     - switch_ratio, 36
     - frame-boundary switch with the same target and a period ratio of 3 at D = 8
   * - ``top_switch_round_trip``
     - ARC
     - switch_round_trip, 34
     - PR(a,b,a) to PR(a,b,b,a) and back two frames later at the top rate, a junction
       gap of half a sample and a carried fifth instant
   * - ``top_switch_late_arm``
     - DVD4 to CD24
     - switch_late_arm, 35
     - switch armed 40 bits before a frame start, so B is the frame start after it
   * - ``top_switch_reset_after``
     - DVD1 to CD8
     - switch_reset_after, 39
     - soft reset after the front end passed B and before the switch completed. The new
       entry must be loaded and lock again within three frames of B.
   * - ``top_switch_reset_before``
     - DVD1
     - switch_reset_before, 40
     - soft reset after the NCO took the request and before the front end passed B. The
       switch is cancelled and the old row locks again.

Damaged recordings
~~~~~~~~~~~~~~~~~~

The three damage tests run at 30 dB with a 0.4 % offset over 20,000 bits, so the loop is
in TRACK and the framer is framed several frames before the damage. The generator
damages the recorded transitions of the first frame that starts at or after bit 10,000,
before the optics, so the ADC stream, ``truth.txt`` and its frame starts all show the
damage. ``sw_model.damage`` does the work:

- ``sync_miss`` moves one or two edges of that frame's sync by one bit, keeping every run
  legal and the first edge in place. It takes the first move that puts the sync two
  transitions beyond the tolerance at every shift within 16 bits, or else the move that
  gets furthest, and never one that leaves a match. Shifts where the data already
  matched before the damage are not checked. The margin comes to one transition for the
  CD sync, two for DVD and three for BD.
- ``slip_early`` removes one bit from the data run nearest the middle of the frame (a run
  longer than d + 1), and ``slip_late`` adds one to a run shorter than k + 1. Every later
  frame start moves by that bit.

With the window of 4 the framer inserts the broken sync at its expected place. It fills
the early frame with one erased bit at its end, and drops the one surplus bit at the end
of the late one.

A damage test passes when, besides every beat matching, the model's beats show the
damage and ``measure.py`` meets the targets in ``case.json``. For a slip that means
exactly one word flagged ``slip`` and no inserted frame start, and for the missed sync
exactly one frame start without ``sync_found`` and no slip. The targets are no silent
error, no frame off a transmitted frame start and at most one slip (none for
``sync_miss``).

Sync aliases in legal data
~~~~~~~~~~~~~~~~~~~~~~~~~~

Legal d = 2 data can lie one transition from the CD or the DVD sync, and with a sync
tolerance of 1 the framer starts a frame on such a lone match without any flag. This
test keeps a DVD stream with such data at the recommended tolerance of 0. Besides every
beat matching, ``measure.py`` must find lock within 4,000 bits, no slip, no silent error
and no frame off a transmitted frame start. The CD counterparts are
``top_cd_sync_alias_37`` and ``top_cd_sync_alias_33``, the ``switch_ratio`` stream with
seeds 37 and 33.

.. list-table::
   :header-rows: 1
   :widths: 26 12 18 44

   * - Name
     - Row
     - Scenario, seed
     - What it covers
   * - ``top_dvd_sync_alias_85``
     - DVD8
     - clean_frames, 85
     - 30 dB, 0.4 % offset, 20,000 bits, baseline loop off. The data at bit 723 has runs
       of 4, 5, 9, 5, 4 and 4 bits, one transition from the sync. With a tolerance of 1
       the framer framed there (lock at 5,749 bits, 3 misframed frames).

Detectors, adaptive loops and defects
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests run the whole data path with the Viterbi detector selected
(``DETECT_CTRL.DETECTOR`` = 1) or with the defect detector set to react, and are checked
beat for beat against the model. Every test of the table except ``top_adapt_limits`` and
``top_vit_pinned``, whose samples or taps are wrong by design, then runs ``measure.py`` (or ``check_case.py`` for the round
trip) on the model's beats against ``truth.txt``, with a target of no silent error. A defect test uses envelope settings that see a full
dropout within the HOLD copy of the timing loop: attack shift 1, decay shift 2, dropout
level 120 and bright level 200. A dropout level of 200 also flags the 14T run of the DVD
sync as a one-word defect, which erases about 100 good bits at every such sync. A bright
level of 300 lets the bottom envelope of the bright defect hover around the level, so the
defect is first seen 76 bits in, beyond the pre-guard, and 14 bits in error go out
unerased. Its targets are those of the requirements for a dropout of
up to 500 bits: no slip, unerased output within 300 bits of the defect's end, and no
unerased bit in error inside it.

.. list-table::
   :header-rows: 1
   :widths: 26 12 18 44

   * - Name
     - Row
     - Scenario, seed
     - What it covers
   * - ``top_vit_bd2_clean``
     - BD2
     - vit_clean, 41
     - Viterbi on a d = 1 PR(a,b,a) stream, 40 % ``tready``
   * - ``top_vit_bd2_noisy``
     - BD2
     - vit_noisy, 42
     - the same at 24 dB with rate modulation
   * - ``top_vit_dvd4_clean``
     - DVD4
     - vit_clean, 43
     - Viterbi on a d = 2 PR(a,b,b,a) stream, 40 % ``tready``
   * - ``top_vit_dvd4_noisy``
     - DVD4
     - vit_noisy, 44
     - the same at 24 dB with rate modulation
   * - ``top_vit_switch_target``
     - BD2 to DVD4
     - vit_switch_target, 45
     - frame-boundary switch between targets with the Viterbi on in both entries
   * - ``top_vit_switch_round_trip``
     - ARC
     - vit_switch_round_trip, 46
     - as ``top_switch_round_trip`` with the Viterbi on, checked by ``check_case.py`` for
       lost and repeated bits
   * - ``top_vit_lock_ARC``
     - ARC
     - vit_lock, 47
     - lock from +2 % with the Viterbi, unflagged errors counted by ``measure.py``
   * - ``top_adapt_limits``
     - BD4
     - adapt_limits, 48
     - equalizer taps starting at -512 and 511 with ``MU_SHIFT`` 0 and no leak, levels
       from a = b = 511 (clamped), level threshold 1 and baseline shift 1
   * - ``top_adapt_freeze``
     - BD2
     - adapt_freeze, 49
     - ``ADAPT_CTRL`` written under traffic (all frozen, free, each bit alone) with
       ``MU_SHIFT`` 8, a leak shift of 6, level threshold 4 and baseline shift 8
   * - ``top_vit_soft_reset``
     - BD4
     - vit_soft_reset, 50
     - soft reset mid-stream with the Viterbi selected
   * - ``top_vit_pinned``
     - BD4
     - vit_pinned, 51
     - ADC codes pinned at 0 and 255 through the whole chain, Viterbi selected
   * - ``top_dropout_BD2``
     - BD2
     - dropout, 52
     - a dropout of 500 bits, measured against the defect-recovery target
   * - ``top_dropout_DVD8``
     - DVD8
     - dropout, 53
     - the same on a d = 2 row
   * - ``top_bright_BD4``
     - BD4
     - bright, 54
     - a bright defect of 500 bits
   * - ``top_defect_sync_DVD8``
     - DVD8
     - defect_sync, 55
     - a dropout of 500 bits that starts 9 bits into a sync pattern
   * - ``top_defect_long_BD2``
     - BD2
     - defect_long, 56
     - a dropout of 2,000 bits, past the hold limit of 600, so the loop goes through
       HOLD_EXPIRED. Its targets are no silent error and no unerased error inside it.
   * - ``top_defect_acquire_BD2``
     - BD2
     - defect_acquire, 70
     - a dropout of 500 bits from bit 200, before the framer has locked. The output is
       erased until lock, so unerased output must come within the lock figure of 4,000 bits
       of the dropout's end, with no slip and no unerased error.
   * - ``top_defect_back_DVD8``
     - DVD8
     - defect_back, 71
     - two dropouts of 500 bits 40 bits apart, the second inside the post-guard of the
       first, with the targets of one dropout and the resume distance taken after the
       second. ``HOLD_LIMIT`` is 1,200, so the one hold of 1,104 bits that the pair makes
       does not expire.
   * - ``top_defect_back_expire_DVD8``
     - DVD8
     - defect_back_expire, 71
     - the same stream at the recommended ``HOLD_LIMIT`` of 600. The hold expires during
       the second dropout and the loop relocks through PHASE_ACQ, so the resume distance
       after the second dropout is held to the lock figure of 4,000 bits. The other
       targets are those of one dropout, and no frame may be misframed.
   * - ``top_asym_pos_limit_BD2``
     - BD2
     - asym_pos_limit, 72
     - marks 10 % longer than spaces, baseline shift 2, limit equalizer on
   * - ``top_asym_neg_bypass_BD2``
     - BD2
     - asym_neg_bypass, 73
     - marks 10 % shorter, limit equalizer bypassed
   * - ``top_asym_dc_step_limit_BD4``
     - BD4
     - asym_dc_step_limit, 74
     - a DC step of 10 ADC codes in the middle of the stream, limit equalizer on
   * - ``top_asym_pos_bypass_ARC``
     - ARC
     - asym_pos_bypass, 75
     - marks 10 % longer, limit equalizer bypassed
   * - ``top_asym_neg_limit_ARC``
     - ARC
     - asym_neg_limit, 76
     - marks 10 % shorter, limit equalizer on
   * - ``top_asym_dc_step_bypass_ARC``
     - ARC
     - asym_dc_step_bypass, 77
     - the DC step with the limit equalizer bypassed

The asymmetry streams run at 30 dB with a 0.4 % offset over 20,000 bits, with
``BASELINE_SHIFT`` at 2 as in the settling example of the asymmetry page. Where the
limit equalizer is on, the clip level is 64 and the boost 64 (0.125). The DC step is added
to the ADC codes from the clock of the middle bit on, so it is 40 sample units at unity
gain. Besides the beat check and the lock, slip and silent-error targets, ``gen_case.py``
records the model's baseline in every clock from 2,000 bits after the step (or after the
start) and ``measure.py`` checks it:

- after a DC step it must stay within 4 sample units of its level before the step plus the
  step;
- without a step it must stay within a band of 8 sample units, 4 on each side of its
  middle;
- the unerased output after lock must carry no more DC than the transmitted bits, by at
  most 0.01 in the fraction of ones of the NRZ level.

The RTL matches the model beat for beat in all nine tests. ``top_defect_acquire_BD2`` and
both ``top_defect_back`` tests pass their targets. Valid bits resume 74 bits after the
second dropout of ``top_defect_back_DVD8`` and 322 bits after it in
``top_defect_back_expire_DVD8``, where the hold limit runs out (the pair is one hold, see
the timing loop page, "Recommended settings"). The pair is not a dropout of up to 500 bits,
so the defect-recovery target of 300 bits does not apply to the expired case. The other six
tests miss a target on the model's beats and stay in ``dv/known_failures.txt``:

.. list-table::
   :header-rows: 1
   :widths: 34 16 14 12 24

   * - Test
     - Lock (bits)
     - Unflagged errors
     - Misframed
     - Baseline after settling
   * - ``top_asym_pos_limit_BD2``
     - none
     - 0
     - 0
     - 1 to 70
   * - ``top_asym_neg_bypass_BD2``
     - none
     - 0
     - 0
     - -20 to 35
   * - ``top_asym_dc_step_limit_BD4``
     - 429
     - 0
     - 0
     - 3 to 28, level 44.7
   * - ``top_asym_pos_bypass_ARC``
     - 1,173
     - 0
     - 0
     - -12 to 26
   * - ``top_asym_neg_limit_ARC``
     - 12,199
     - 0
     - 0
     - -31 to 17
   * - ``top_asym_dc_step_bypass_ARC``
     - 15,197
     - 1,833
     - 3
     - 11 to 41, level 44.6

At shift 2 the baseline follows the running digital sum of the data by a quarter sample
unit per bit, and a DC step that lies inside the eye flips no decision, so the loop does
not see it (both are caveats of the asymmetry page). On the model, the same ARC DC-step
stream gives no unflagged error with the loop off or at the rows' default shift of 10, and
the BD2 stream with long marks locks at 881 bits in both cases. The unflagged errors of
``top_asym_dc_step_bypass_ARC`` therefore come from the fast loop.

Asymmetry at the recommended shift
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The asymmetry page recommends ``BASELINE_SHIFT`` from 8 to 16 and measures the range on
the model. The streams above run again at shift 8, with the same seeds, plus three
streams on DVD8 to cover a d = 2 row with the limit equalizer bypassed, and the archive
DC step once more over 200,000 bits. The targets and the settling point of 2,000 bits are
those of the section above. Every test matches the model beat for beat on the RTL. The
six long- and short-mark streams pass. The three DC-step streams of 20,000 bits lose lock
after the step and stay erased to the end with no unflagged error, so they miss the lock,
baseline and DC targets and stand in ``dv/known_failures.txt``. No shift from 0 to 16
meets those targets on the model.

.. list-table::
   :header-rows: 1
   :widths: 30 8 24 8 8 8 14

   * - Name
     - Row
     - Scenario, seed
     - Lock (bits)
     - Unflagged errors
     - Misframed
     - Baseline after settling
   * - ``top_asym_pos_limit_BD2_shift8``
     - BD2
     - asym_pos_limit_shift8, 72
     - 881
     - 0
     - 0
     - 0 to 1
   * - ``top_asym_neg_bypass_BD2_shift8``
     - BD2
     - asym_neg_bypass_shift8, 73
     - 497
     - 0
     - 0
     - -1 to 1
   * - ``top_asym_dc_step_limit_BD4_shift8``
     - BD4
     - asym_dc_step_limit_shift8, 74
     - none
     - 0
     - 0
     - 0 to 3, level 39.9
   * - ``top_asym_pos_bypass_ARC_shift8``
     - ARC
     - asym_pos_bypass_shift8, 75
     - 1,173
     - 0
     - 0
     - -1 to 0
   * - ``top_asym_neg_limit_ARC_shift8``
     - ARC
     - asym_neg_limit_shift8, 76
     - 2,449
     - 0
     - 0
     - -1 to 0
   * - ``top_asym_dc_step_bypass_ARC_shift8``
     - ARC
     - asym_dc_step_bypass_shift8, 77
     - none
     - 0
     - 0
     - 0 to 3, level 39.7
   * - ``top_asym_pos_bypass_DVD8_shift8``
     - DVD8
     - asym_pos_bypass_shift8, 78
     - 682
     - 0
     - 0
     - -1 to 0
   * - ``top_asym_neg_bypass_DVD8_shift8``
     - DVD8
     - asym_neg_bypass_shift8, 79
     - 2,099
     - 0
     - 0
     - -1 to 0
   * - ``top_asym_dc_step_bypass_DVD8_shift8``
     - DVD8
     - asym_dc_step_bypass_shift8, 80
     - none
     - 0
     - 0
     - 0 to 1, level 39.5
   * - ``top_asym_dc_step_bypass_ARC_shift8_long``
     - ARC
     - asym_dc_step_bypass_shift8, 77
     - 199,353
     - 275
     - 2
     - 0 to 26, level 39.0

``top_asym_dc_step_bypass_ARC_shift8_long`` runs the archive DC step over 200,000 bits
with the step at bit 100,000 and is part of ``make targets``, not ``make test``. It shows
what the shorter streams hide. The output stays erased while the baseline takes part of
the step, and then the timing loop reaches TRACK on a signal whose slicer is still off
and 275 bits leave in error without an erasure flag. This is a silent failure that no
baseline shift avoids (see the asymmetry page), so the test stands in
``dv/known_failures.txt``. It needs the erasure rule or the lock detection to catch a
channel that locks on an offset signal, and that work belongs to the timing loop and the
framer.

Asymmetry with the crossing term
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The asymmetry page adds a crossing term to the baseline loop, which steps only while the
timing loop is in TRACK, and recommends ``BASELINE_SHIFT`` 8 with ``CROSS_SHIFT`` 7. The
nine streams above run once more at those shifts, with the same rows and seeds (scenarios
``asym_<stream>_cross``), and the DC step runs over 200,000 bits on the archive row and
over 400,000 bits on DVD8 under ``make targets``. The targets are those of the asymmetry
streams. The figures below are those of the model (``gen_case.py`` and ``measure.py``).
Every test in the table was run on the RTL with the gate and matches the model beat for
beat, the two long streams included.

.. list-table::
   :header-rows: 1
   :widths: 30 8 24 8 8 8 14

   * - Name
     - Row
     - Scenario, seed
     - Lock (bits)
     - Unflagged errors
     - Misframed
     - Baseline after settling
   * - ``top_asym_pos_limit_BD2_cross``
     - BD2
     - asym_pos_limit_cross, 72
     - 881
     - 0
     - 0
     - 11 to 15
   * - ``top_asym_neg_bypass_BD2_cross``
     - BD2
     - asym_neg_bypass_cross, 73
     - 497
     - 0
     - 0
     - -15 to -12
   * - ``top_asym_dc_step_limit_BD4_cross``
     - BD4
     - asym_dc_step_limit_cross, 74
     - 429
     - 0
     - 0
     - 37 to 42, level 39.9
   * - ``top_asym_pos_bypass_ARC_cross``
     - ARC
     - asym_pos_bypass_cross, 75
     - 1,173
     - 0
     - 0
     - 9 to 15
   * - ``top_asym_neg_limit_ARC_cross``
     - ARC
     - asym_neg_limit_cross, 76
     - 2,449
     - 0
     - 0
     - -16 to -1
   * - ``top_asym_dc_step_bypass_ARC_cross``
     - ARC
     - asym_dc_step_bypass_cross, 77
     - 12,648
     - 4
     - 0
     - 20 to 42, level 40.3
   * - ``top_asym_pos_bypass_DVD8_cross``
     - DVD8
     - asym_pos_bypass_cross, 78
     - 682
     - 0
     - 0
     - 6 to 11
   * - ``top_asym_neg_bypass_DVD8_cross``
     - DVD8
     - asym_neg_bypass_cross, 79
     - 2,099
     - 0
     - 0
     - -11 to -1
   * - ``top_asym_dc_step_bypass_DVD8_cross``
     - DVD8
     - asym_dc_step_bypass_cross, 80
     - 793
     - 0
     - 0
     - 38 to 42, level 40.5
   * - ``top_asym_dc_step_bypass_ARC_cross_long``
     - ARC
     - asym_dc_step_bypass_cross, 77
     - 793
     - 0
     - 0
     - 37 to 43, level 40.6
   * - ``top_asym_dc_step_bypass_DVD8_cross_long``
     - DVD8
     - asym_dc_step_bypass_cross, 80
     - 449
     - 0
     - 0
     - 37 to 43, level 39.5

Every stream without a DC step locks at the same bit as at shift 8 without the term,
because the term waits for TRACK. With marks longer than the spaces the baseline then settles away from 0 (about
13 units on BD2 and ARC), where the crossings lie, and with shorter marks it settles below
0. On ``top_asym_neg_limit_ARC_cross`` and ``top_asym_neg_bypass_DVD8_cross`` the timing
loop reaches TRACK only after 2,000 bits, so the baseline is still on its way to the
crossing level where the settling window starts, and both miss the baseline target. From
2,000 bits after TRACK both stay within 4 units. On the archive row the 20,000-bit DC step
breaks lock before the term has taken it, the term stops until TRACK returns, and the
channel relocks with 4 wrong bits that carry no erasure flag. The same step over 200,000
bits, which falls on other data, keeps lock. These three tests stand in
``dv/known_failures.txt``.

Defect-recovery target
~~~~~~~~~~~~~~~~~~~~~~

``make targets-defect`` runs one ``dropout`` stream of 16,000 bits at the highest and the
lowest rate of every format, with the defect fields of the section above. The dropout of
500 bits starts at bit 8,000, well after lock. Each stream is checked beat for beat through
the RTL, and ``measure.py`` then holds it to the requirements' target: no slip, unerased
output within 300 bits of the dropout's end and no unerased bit in error inside it.
``make targets`` depends on ``targets-defect``, and the rows are not part of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 34 12 22 16 16

   * - Test
     - Seed
     - Resume (bits after the end)
     - Unflagged errors inside
     - Slips
   * - ``top_defect_target_CD1``
     - 60
     - 69
     - 0
     - 0
   * - ``top_defect_target_CD24``
     - 61
     - 69
     - 0
     - 0
   * - ``top_defect_target_DVD1``
     - 62
     - 69
     - 0
     - 0
   * - ``top_defect_target_DVD8``
     - 63
     - 69
     - 0
     - 0
   * - ``top_defect_target_BD1``
     - 64
     - 69
     - 0
     - 0
   * - ``top_defect_target_BD4``
     - 65
     - 69
     - 0
     - 0
   * - ``top_defect_target_ARC``
     - 66
     - 70
     - 0
     - 0

All seven pass, with no silent error anywhere in the stream. The resume distance is set by
the post-guard of 64 bits and the few bits the envelopes take to recover. Each row runs in
under 10 seconds on the RTL, the CD1 row being the longest with 295,000 clocks.

Monitor, error injection and switch pairs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests program the monitor during the stream, and their read-back covers what they
program. The capture window is read up to two words past ``COUNT`` (or with one refused
read while the capture still runs), and only both valid bits of ``QM_STATUS`` are
compared. The read-back ends with five accesses that answer ``PSLVERR`` in every state: an
unmapped and a misaligned monitor word, writes to ``QM_JITTER`` and ``CAP_STATUS`` and a
write to the window. The monitor model is ``sw_model.qmon``, written from :doc:`units/qmon`.
It takes each tap, the decided bits, the timing loop's phase errors and the event pulses
in the clock in which the top model produces them, because :doc:`datapath` gives no
latency from a unit to the monitor.

``dv/model/monitor_case.py`` adds the monitor's register lines to a generated case. Its
arming, trigger, stop, restart and clear writes are placed at a fraction of the stream, at
least 8 clocks from every other timed write. With ``--jitter-edge`` the last ``QM_CTRL``
write moves on to the first clock at which the model has phase errors at the monitor in
the given clocks relative to its access phase. The averages keep only the values that
reach the monitor after the access phase, so an error in the access phase and one in the
clock after it show whether the top level delivers each error in the model's clock.
``dv/model/inject.py`` damages the ADC stream of a clean case, and
``dv/model/switch_case.py`` writes the switch-pair cases.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Name
     - Row
     - What it covers
   * - ``top_qmon_hist_clean``
     - DVD4
     - d = 2 histograms, jitter over 2^7 phase errors, margin over 2^8 words, tap 4
       captured around a soft trigger with 300 words before it
   * - ``top_qmon_hist_noisy``
     - CD24
     - noisy histograms and jitter over 2^5 errors with a ``CLEAR`` at 40 % of the
       stream, in a clock with a phase error at the monitor, tap 2 captured, 50 %
       ``tready``
   * - ``top_qmon_jitter_noisy``
     - ARC
     - jitter on a noisy d = 1 stream over 2^4 errors, a restart to 2^8 at 30 % and a
       ``CLEAR`` back to 2^4 at 70 % between phase errors in two adjacent clocks
   * - ``top_qmon_window_busy``
     - BD4
     - a capture armed with the slip trigger on a clean stream, so the window read after
       the stream is refused, and jitter over 2^6 errors
   * - ``top_qmon_stop``
     - DVD8
     - a capture of tap 1 ended by ``STOP`` before any trigger, read back in full
   * - ``top_qmon_tap<t>_trigger<g>``
     - see text
     - tap t captured with trigger g, 768 words before it, armed at 20 % of the stream
   * - ``top_err_pinned``
     - BD4
     - pinned codes reach ``CNT_ADC_CLIP`` and ``ADC_CLIP``
   * - ``top_err_clip``
     - BD4
     - 40 single codes forced to 0 or 255 in TRACK
   * - ``top_err_flip``
     - DVD4
     - 12 places where two samples are mirrored about mid-scale, which breaks the run
       length and reaches ``CNT_RLL_CORR``
   * - ``top_err_stuck_valid``
     - DVD8
     - ``adc_valid_i`` held low for 3,000 clocks in TRACK while the codes toggle, with no
       silent error after it
   * - ``top_err_overflow``
     - ARC
     - ``tready`` held low for 400 and 700 clocks, ``CNT_FIFO_OVERFLOW``,
       ``FIFO_OVERFLOW`` and the discontinuity flag, no silent error
   * - ``top_err_sync_miss``
     - DVD8
     - a sync damaged beyond the tolerance reaches ``CNT_SYNC_INSERTED`` and
       ``SYNC_INSERTED``
   * - ``top_err_slip_early``
     - BD4
     - a slip reaches ``CNT_SLIP`` and ``SLIP`` and triggers a capture of tap 4
   * - ``top_err_dropout``
     - DVD8
     - a 500-bit dropout reaches ``CNT_DEFECT``, ``DEFECT_START`` and ``DEFECT_END`` and
       triggers a capture, against the defect-recovery target
   * - ``top_soft_reset_first_access``
     - BD4
     - a soft reset under traffic with the capture armed by a write whose setup phase is
       the first clock after ``DP_RESET`` falls
   * - ``top_switch_pair_<a>_<b>``
     - a, b
     - frame-boundary switches from a to b and back two frames later, with the Viterbi
       detector feeding the framer, 60 % ``tready``, then ``check_case.py``

Triggers 0 and 3 run on a clean BD4 stream and a ``slip_early`` stream. Triggers 1 and 2
run on the DVD8 dropout stream, and a soft trigger at 90 % of the stream stands behind
each event trigger so that the capture completes either way. No stream of the suite loses
lock, so trigger 2 only shows that no other event triggers it. CI runs the pairs (0, 0),
(1, 1), (3, 3) and (4, 2), and ``make targets`` runs the other 16.

The error-injection tests run ``measure.py`` where the specification flags the damage
(overflow, stuck valid, sync, slip and dropout). Clipped codes and mirrored samples in
TRACK are not flagged by any rule, so those tests check the counters and the beats only.
The switch pairs share a decimation. CI runs BD4 with DVD8, CD24 with BD2 and a target
switch on ARC. ``make targets`` runs every other pair of one decimation (CD8 with DVD1,
CD1 with CD8 and with DVD1, CD24 with DVD4, DVD4 with BD2, DVD8 with ARC and BD4 with ARC)
and a target switch on every other row.

Every test of this section passes in CI. Under ``make targets`` all 16 capture pairs pass,
and all 16 switch pairs match the model beat for beat, but ``check_case.py`` fails CD1
with CD8 (1 lost bit, 2 slips, 16 unflagged bit errors) and CD1 with DVD1 (1 lost bit, 2
slips, 10 unflagged bit errors). CD1 takes the low-pass FIR, whose delay is one sample
longer than the identity FIR of the other two rows, and bit B is placed without that
sample. Both stay in ``dv/known_failures.txt``.

Lock target
~~~~~~~~~~~

The lock tests run the ``lock`` scenario (2 % fast) or the ``lock_slow`` scenario (2 %
slow), both with 0.5 % sinusoidal rate modulation over a period of 50,000 bits. Each
stream is checked bit for bit through the RTL, and then ``measure.py`` runs on the case.
The measurement passes when frequency and phase lock are reached within 4,000 channel
bits and no cycle slip occurs afterwards.

.. list-table::
   :header-rows: 1
   :widths: 45 15 40

   * - Test
     - Bits
     - Run
   * - ``top_lock_CD8_ci``, ``top_lock_slow_DVD8_ci``, ``top_lock_slow_BD1_ci``,
       ``top_lock_ARC_ci``
     - 60,000
     - ``make test`` (CI)
   * - ``top_lock_<row>_full`` and ``top_lock_slow_<row>_full`` for every row of the
       rate table
     - 1,000,000
     - ``make targets`` only

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Where
   * - Beat held under backpressure
     - ``axis_stall_c`` in the testbench
   * - Frame end with fewer than 32 valid bits
     - ``axis_short_last_c``
   * - Discontinuity, slip, inserted sync (``frame_start`` without ``sync_found``)
     - ``axis_discontinuity_c``, ``axis_slip_c``, ``axis_inserted_c``
   * - ``PSLVERR`` answered
     - ``apb_error_c``
   * - ``irq_o`` rising
     - ``irq_rise_c``
   * - ADC bubble
     - ``adc_bubble_c``

Design review cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - Case
     - Failing case
     - Covered by
   * - DR-01
     - Phase detector on the decided sample
     - ``top_lock_*``, bit-exact streams at both targets
   * - DR-02
     - RLL rule A deleting legal 2T runs
     - ``top_bd*`` and ``top_arc_noisy`` (d = 1)
   * - DR-03
     - Frequency detector stage 2 never measuring
     - ``top_lock_*``
   * - DR-04
     - Stage 1 counting corrected bits and sync runs
     - ``top_lock_*``
   * - DR-05
     - mu of 1 or more when r rises
     - ``top_arc_noisy``, ``top_lock_ARC_ci``
   * - DR-06
     - Clock-counted latencies at low rates
     - ``top_cd8_clean``, ``top_dvd1_noisy``
   * - DR-07
     - Rate switch off bit B, D change under traffic
     - ``top_switch_frame``, ``top_reg_switch_rules``
   * - DR-08
     - Soft reset under backpressure
     - ``top_soft_reset``, ``axis_hold_a``
   * - DR-09
     - Soft reset with a switch in flight
     - ``top_switch_soft_reset``, ``top_reg_switch_rules``
   * - DR-10
     - HOLD rules under long dropouts
     - ``top_dropout_BD2``, ``top_dropout_DVD8``, ``top_defect_long_BD2``,
       ``targets-defect``
   * - DR-11
     - Model run time in CI
     - reduced lock rows above
   * - DR-12
     - Whole-word switch in bit-exact units
     - ``top_switch_frame``, ``top_switch_target``, ``top_vit_switch_target``
   * - DR-13
     - ``irq_o`` forced low in soft reset
     - ``top_reg_irq_w1c``
   * - Second review 1
     - Short defect during acquisition
     - ``top_defect_acquire_BD2``
   * - Second review 2
     - Syncs and data as transitions
     - every bit-exact stream test
   * - Second review 3
     - Half-bit phase step at a target switch
     - ``top_switch_target``
   * - Second review 4
     - Switch armed late in a frame
     - ``top_switch_frame``
   * - Second review 5
     - Relative-frequency integrator across a rate change
     - ``top_switch_frame``
   * - Second review 6
     - Stage 2 averaging and off in TRACK
     - ``top_lock_*``
   * - NCO-1
     - Negative kick right after a word's advance
     - ``top_kick_behind_ARC``, ``top_kick_behind_CD1``
   * - NCO-2
     - Bit B placed with the old period at a rate switch
     - ``top_switch_ratio``
   * - NCO-3
     - Half-period advance at a target change, five instants in a word
     - ``top_switch_round_trip``
   * - NCO-4
     - Switch armed within the lead of the next frame start
     - ``top_switch_late_arm``
   * - NCO-5
     - Soft reset after the front end passed B
     - ``top_switch_reset_after``, ``top_switch_reset_before``

Results
-------

The last run of ``make test`` on this release, in ``.ci/run`` on a clean clone, passed
every test above: 197 passed, 0 failed, and the 15 tests of ``dv/known_failures.txt``
failed as listed there (the asymmetry streams at ``BASELINE_SHIFT`` 2, the DC steps at 8
without the crossing term, three ``_cross`` streams and three lock streams on other seeds).
Every top-level stream matched the model beat for beat, including the known failures,
which miss a measured target, not the beat check.

The lock figures of every row over one million bits come from ``make targets`` and are
listed in the README, together with the accuracy, defect-recovery and mode-switching
figures.
