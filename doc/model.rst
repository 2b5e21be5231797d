Bit-true model and channel generator
====================================

The Python package ``dv/model/sw_model`` holds one transaction-level model of the whole
block, from ADC words to AXI4-Stream beats, and the channel generator that makes the
streams it runs on. The model is written from :doc:`datapath`, :doc:`interface` and the
unit pages alone, without reading the RTL. Where a page is silent or ambiguous, the choice
the model makes is listed under `Open points`_. When model and RTL disagree, the
specification decides which one is fixed.

The channel generator (``sw_model.channel``) and the per-format register values
(``sw_model.formats``) can be used on their own, for example to tune timing-loop gains on
a realistic stream.

Running it
----------

The model needs Python 3.11, NumPy and SciPy, and its tests need pytest. Everything runs
from the repository root with ``dv/model`` on the path.

.. code-block:: sh

   PYTHONPATH=dv/model python3 dv/model/gen_case.py --scenario lock --row BD1 --seed 30 \
       --bits 60000 --out build/top/lock_bd1
   PYTHONPATH=dv/model python3 dv/model/measure.py build/top/lock_bd1
   make model

``gen_case.py`` writes ``config.txt``, ``adc.txt``, ``truth.txt``, ``case.json`` and, from
the model, ``expect.txt``, ``reads.txt`` and ``decisions.txt`` (plus ``ready.txt`` for the
overflow case). ``measure.py`` compares the beats of ``expect.txt`` (or of another file
given with ``--beats``) with the truth, prints the figures of `Lock and slip
measurement`_ and exits non-zero when a target in ``case.json`` is missed. ``make model``
runs the tests in ``dv/model/tests``.

Channel generator
-----------------

``channel.generate(row, bits, seed, **impairments)`` returns a ``Channel`` record.

.. code-block:: python

   from sw_model import channel
   chan = channel.generate("BD1", bits=50_000, seed=3, freq_offset=0.02, snr_db=22.0)
   chan.adc            # uint8 (clocks, 4), lane 0 oldest
   chan.valid          # bool per clock
   chan.nrz            # transmitted NRZ levels, one per channel bit
   chan.transitions    # t[n] = b[n] xor b[n-1], with b[-1] = 0
   chan.frame_start    # bit positions of the first sync bit of every frame
   chan.bit_time       # position of every bit centre in valid ADC samples
   chan.sampled_bits   # bits whose centre lies inside the sampled stream
   chan.switches       # (row, bit) of every rate or target change

Data and frames
~~~~~~~~~~~~~~~

Run lengths are drawn from the row's (d, k) with a probability falling by 0.65 per extra
bit, which is close to the spectrum of real RLL codes. A random lead-in of data comes
first, then frames back to back, each starting with the row's sync. The sync patterns are
written as transitions and chosen like the discs' own. Their long runs lie outside the
data's run limits, except for CD, where data may carry one 11T run but never two in a row
and never next to the sync. The ``sync_run`` argument breaks that last rule on purpose. It
places an 11T data run right before or right after a share of the syncs of the CD and DVD
rows, on a side drawn per sync, so that the CD sync also appears 11 bits off.

.. table:: Sync patterns per row

   ==================  ====================================  ===================  =========
   Rows                Sync (transitions, first bit first)   Sync runs            Data runs
   ==================  ====================================  ===================  =========
   CD1, CD8, CD24      ``100000000001000000000010``          11, 11               3 to 11
   DVD1, DVD4, DVD8    ``10001000010000000000000100010001``  4, 5, 14, 4, 4       3 to 11
   BD1, BD2, BD4, ARC  ``10010000000010000000010010001001``  3, 9, 9, 3, 4, 3     2 to 8
   ==================  ====================================  ===================  =========

.. table:: Framer fields of the sync per row

   ==================  ===============  ===============  ============  =============
   Rows                ``pattern``      ``mask``         ``sync_len``  ``tolerance``
   ==================  ===============  ===============  ============  =============
   CD1, CD8, CD24      0x00400801       0x00FFFFFF       24            0
   DVD1, DVD4, DVD8    0x88800211       0xFFFFFFFF       32            0
   BD1, BD2, BD4, ARC  0x91201009       0xFFFFFFFF       32            1
   ==================  ===============  ===============  ============  =============

Optics, noise and the ADC
~~~~~~~~~~~~~~~~~~~~~~~~~

The NRZ levels (+1 for a mark) are placed on a grid of 16 points per bit and filtered by
the line-spread function of a circular pupil (Braat-Hopkins MTF) with the cutoff
``2 NA / lambda`` expressed per channel bit: 0.320 for CD, 0.246 for DVD, 0.313 for BD
and 0.275 for the archive format, which we take as 12 % denser than BD. A drive's analog
front end boosts short marks before the ADC, so we add a three-tap boost
``(-k, 1 + 2k, -k)`` at one-bit spacing with unity gain at DC (k = 0.5 for CD, 1.0 for DVD
and BD, 1.5 for the archive format). Without it a plain slicer cannot read BD 2T marks at
all, because the MTF leaves them about 10 % of the long-run amplitude.

Noise is white Gaussian on the grid, low-passed to one cycle per bit and shaped by the
same boost, then scaled so that the long-run level over its RMS is ``snr_db``. The wave
is sampled at the ADC instants by linear interpolation of the grid. The sample clock runs
at ``r / D`` bits per sample times ``1 + freq_offset``, with sinusoidal rate modulation of
peak ``modulation`` and period ``modulation_period`` bits. Codes are
``round(128 + 128 * amplitude * (wave + dc))`` clipped to 0 to 255. The default amplitude
of 0.5 puts long runs at about 64 codes, which the unity gain of 64 turns into the
+/-256 sample LSBs that the timing-loop page assumes.

Note that the noise lives on the bit grid. Two streams of the same row and seed carry the
same data and the same noise on every bit, whatever their offsets, so a noise error on
the ``lock`` stream usually turns up on the ``lock_slow`` stream at the same bit.
``noise_seed`` reads the same data through other noise.

.. table:: Arguments of ``channel.generate``

   =====================================  ==========  ====================================================
   Argument                               Default     Meaning
   =====================================  ==========  ====================================================
   ``freq_offset``                        0.0         relative channel-rate offset (0.02 is 2 % fast)
   ``modulation``, ``modulation_period``  0.0, 50000  peak relative rate modulation and its period in bits
   ``phase``                              0.0         bit position of the first sample
   ``snr_db``                             None        long-run level over noise RMS at the ADC (None for
                                                      no noise)
   ``asymmetry``                          0.0         mark-length change in bits, half on each edge,
                                                      rounded to 1/16 bit per edge
   ``amplitude``, ``dc``                  0.5, 0.0    long-run level and offset as fractions of the ADC
                                                      half scale
   ``defects``                            ()          ``(kind, start_bit, length_bits)`` with kind
                                                      ``"dropout"`` (signal falls to 10 %) or ``"bright"``
                                                      (signal falls to 30 % and moves to +1.3)
   ``valid_gaps``                         0.0         probability that a clock is a bubble
   ``pinned``                             0.0         probability that a code is forced to 0 or 255
   ``switch``                             None        ``(row, bit)`` or a list of them. The stream changes
                                                      to that row at that bit, which starts with the
                                                      row's sync. The same row again stands for a change
                                                      of target alone.
   ``sync_run``                           0.0         share of syncs with an 11T data run next to them
                                                      (CD and DVD rows)
   ``noise_seed``                         None        seed of a generator of its own for the grid noise
                                                      (None draws it from ``seed`` after the data)
   =====================================  ==========  ====================================================

A switch changes the rate at the left edge of bit B, as a disc does, because the cells
before B keep their old length. The centres of bits B-1 and B are then half an old and
half a new period apart. From CD 2x to DVD 1x at D = 8, for example, the gap is
(37.02 + 12.23) / 2 = 24.63 ADC samples, and an NCO that sampled cell centres and placed B
one old period after B-1 would put every later bit 1.55 samples (one whole DVD bit) late.
The switch tests count the bits that such an error loses or repeats against
``truth.txt``, which holds every transmitted bit.

A bubble pauses the channel, so no bit is lost in it. Bubble clocks carry random codes,
so a design that does not gate on ``valid`` fails at once. ``truth.txt`` has one line per
channel bit: transition, NRZ level, frame start flag and defect flag.

Register values per row
~~~~~~~~~~~~~~~~~~~~~~~

``formats.values(row)`` gives every field of a row's mode entry and
``formats.mode_words(row)`` packs the 64 words. The nominal period ``PERIOD`` is
``round(2^19 / r)``, T_nom in input samples per bit with r from the rate table (559,241
for ARC and 4,852,721 for CD1). Gain is 64 and offset 0. Both FIRs delay the stream by
one sample, so a frame-boundary switch between them keeps bit B on its cell. Rows whose r
is below 0.15 (CD1) take the low-pass (64, 128, 64), and every other row the identity
with tap 1 at 256. ``formats.find`` also knows CD2 (CD 2x at D = 8, r = 0.21609), which is
no row of the rate table and serves the switch test with a period ratio of 3. The
timing-loop fields are the recommended values of the timing-loop page, the framer window
is 4 bits and ``miss_limit`` is 3. ``ACQ_TIMEOUT`` is three frames at a 2 % offset (4,096
bits on CD, 4,608 on DVD and 6,144 on BD and ARC), so one missed sync does not restart
acquisition. The defect fields are ``DROPOUT_LEVEL`` 168 and ``DROPOUT_HYST`` 120 (144 and 128
on ARC, whose clean envelope dips lowest), ``BRIGHT_LEVEL`` 128, ``PRE_GUARD`` 60,
``POST_GUARD`` 64 and ``BRIGHT_HYST`` 64. The fields that are equal on every row are
listed in :doc:`test_plan` (Mode tables of the tests).

The CD and DVD rows take a sync tolerance of 0, because legal data can lie one transition
from their syncs (:doc:`units/framer`, Mode fields). In the data of the channel generator
(200 seeds of 100,000 bits per format) such a window comes about once in 1,300 bits on CD
and once in 62,000 bits on DVD. BD data never came within one transition of the BD sync
(129 windows came within two), so the BD and archive rows keep 1. The tolerance acts only
on the correlators, so the DVD acquisition events still come from the framer's run
detector.

``dv/model/sweep_field.py`` runs one ``gen_case.py`` stream through the top model for
each value of one field and prints the figures of ``measure.py`` (``--set`` holds further
fields at one value). The safe ranges of ``MU_SHIFT`` (:doc:`units/adeq`),
``BRIGHT_LEVEL`` (:doc:`units/defect`) and the baseline shifts (:doc:`units/asym`) were
measured with it. It writes through the register model, so a value below a clamp is
stored clamped (``MU_SHIFT`` 3 to 7 all run as 8), and the runs below a clamp were made
with the clamp switched off in the register model (:doc:`interface`, Safe regions):

.. code-block:: sh

   PYTHONPATH=dv/model python3 dv/model/sweep_field.py --scenario vit_noisy --row BD2 \
       --seed 42 --field eq__mu_shift --values 3 4 5 6 7 8 10 12 14 16
   PYTHONPATH=dv/model python3 dv/model/sweep_field.py --scenario bright --row BD4 \
       --seed 54 --field defect__bright_level --values 25 50 100 128 150 200 225 250 300

Model structure and API
-----------------------

Every unit model is a class built from the decoded mode entry. It holds its own working
copy and its own state, and it is stepped by ``push`` once per valid input word. Clocks
are absolute, and clock 0 is the first line of ``adc.txt``, which is the first clock after
``CTRL.DP_RESET`` is released. A word handed to ``push`` carries the clock at which it is
present at the unit's input port, and every word returned carries the clock at which it
is present at the unit's output port. A word-gated latency of n words means that an
output is returned only by the ``push`` that brings input word k + n, so a model never
steps an idle clock. Side inputs from other units (NCO control, sync events, switch
requests and acknowledges) are queued with the clock at which they appear on the
producer's port, and the consumer applies them in clock order against its own words.

.. table:: Methods every unit model has

   ===================================  ====================================================
   Method                               Meaning
   ===================================  ====================================================
   ``Unit(cfg)``                        state after reset and the ``load_active`` of clock
                                        0, working copy from ``cfg``
   ``push(clock, word, ...)``           one valid input word, returns the output words it
                                        completes as ``(clock, word)``
   ``load(clock, cfg, restart=False)``  ``load_active``, or ``switch_now`` with
                                        ``restart=True``, in that clock
   ``soft_reset(clock)``                ``soft_rst_i`` rises in that clock
   ``set_pending(cfg)``                 the entry that ``NEXT_MODE`` selects
   ``take_events()``                    pulses and side outputs since the last call as
                                        ``(clock, name, value)``
   ===================================  ====================================================

``sw_model.words`` holds one dataclass per packed structure of ``rtl/pkg/sw_pkg.sv`` with
the same field names. Lane masks are integers with lane i in bit i, and samples are tuples
of four signed integers. ``pack()`` gives the bit image of the packed structure and
``unpack(value)`` the reverse, so unit testbench files can carry hex fields.
``OutWord.expect_line()`` gives an ``expect.txt`` line. ``regs.decode(words)`` mirrors
``mode_decode`` and returns a ``ModeCfg`` with the sub-records ``fe``, ``nco``, ``detect``,
``tl``, ``framer``, ``asym``, ``eq``, ``vit``, ``defect`` and ``lqc``, signed fields
sign-extended.

.. list-table:: Unit classes
   :header-rows: 1

   * - Class
     - Calls
     - Returns and events
   * - ``front_end.FrontEnd(valid, codes, segments)``
     - vectorized over the stream, ``fe_switch(clock, fe)``, ``restart(clock, fe)``,
       ``soft_reset(clock)``
     - arrays ``clocks`` and ``samples``, recomputed after each call
   * - ``interp.Interp``
     - ``push(clock, SampleWord)``, ``nco_ctrl(clock, NcoCtrl)``,
       ``switch_req(clock, SwitchReq)``, ``nco_index(clock)``, ``period(clock)``
     - ``BitWord`` list, events ``switch_ack``, ``fe_switch``, ``clamp``, and ``corners``
   * - ``detect.Detect``
     - ``push(clock, BitWord)``, ``crossings(clock, DecisionWord)``,
       ``delay(clock, DecisionWord, lock_state)``
     - ``DecisionWord`` list from ``push``, the word as it leaves on ``decision_o`` from
       ``crossings``, ``DetectWord`` list from ``delay``
   * - ``timing_loop.TimingLoop``
     - ``push(clock, DecisionWord, hold_req=0)``, ``sync(clock, SyncEvent)``,
       ``frame_lost(clock)``, ``restart(clock)``, ``lock_state(clock)``,
       ``word_kind(index)``, ``control(clock)``, ``phase_error(clock)``
     - ``NcoCtrl`` list, events ``lock_acquired``, ``lock_lost``, ``hold_expired``,
       ``acq_restart``, and ``phase_errors`` (clock to error on ``phase_err_o``),
       ``residuals`` per word
   * - ``asym.Asym``
     - ``push(clock, BitWord)``, ``decision(clock, DecisionWord, freeze,
       frozen_by_software)``, ``baseline(clock)``
     - ``(clock, corrected, limited)`` of the held word from ``push``, two clocks after
       the word that releases it
   * - ``adeq.AdaptiveEqualizer``
     - ``push(clock, BitWord, freeze=False)``, ``reference(clock, DecisionWord)``,
       ``tap(k)``
     - equalized ``BitWord`` 4 clocks later, LMS error words in ``errors``
   * - ``viterbi.Viterbi``
     - ``push(clock, BitWord, freeze=False)``, ``levels``, ``accumulator``
     - ``DetectWord`` of the word 14 words earlier, 2 clocks later, event ``margin``
       (2 words and 3 clocks after its word), branch error words in ``errors``
   * - ``viterbi.DetectSelect``
     - ``output(threshold, decided, pending_detector)``, ``clock_edge(...)``
     - the framer's input word and the disagreement mask of one clock
   * - ``defect.Defect``
     - ``push(clock, BitWord)``, ``mark(clock, DetectWord)``
     - ``DefectState`` list from ``push`` (clock t + 4), the ``DetectWord`` with the defect
       erasures ORed in from ``mark`` (clock t + 1)
   * - ``framer.Framer``
     - ``push(clock, DetectWord, lock_state, nco_index, mode_ctrl)``,
       ``switch_ack(clock)``
     - ``OutWord`` list, events ``sync``, ``sync_inserted``, ``switch_req``,
       ``sync_found``, ``frame_lost``, ``slip``, ``switch_done``, ``frame_locked``
   * - ``lqc.QualityCheck``
     - stepped once per framer-input word (`Lock-quality check in the model`_)
     - verdicts, re-init requests and event ``quality_restart``
   * - ``out_fifo.OutFifo(ready)``
     - ``push(clock, OutWord)``, ``dp_reset(clock, level)``, ``drain()``
     - beats in AXI order as ``(clock, OutWord)``, event ``overflow``

Each module also has a function that runs the class over a whole stream with fixed side
inputs, for the unit testbenches: ``front_end.run(valid, codes, cfg)``,
``interp.run(sample_words, cfg, controls)``, ``detect.run(bit_words, cfg, lock_state)``,
``timing_loop.run(decisions, cfg, syncs)``, ``framer.run(detect_words, cfg)``,
``defect.run(bit_words, cfg, detect_words)``, ``asym.run(bit_words, cfg, decisions)``,
``adeq.run(corrected, decisions, cfg)``, ``viterbi.run(equalized, cfg)`` and
``out_fifo.run(words, ready)``.

Unit rules in the model
~~~~~~~~~~~~~~~~~~~~~~~

The interpolator model keeps the period pipelines, the kick path and the operand
register as histories of their inputs, so it can give each word the values of exactly
the clocks the interpolator page names and still step once per word. ``corners`` counts
the cases the NCO tests aim at:

.. table:: Corner counts of ``interp.Interp``

   ==========================================  =============================================
   Name                                        Counted when
   ==========================================  =============================================
   ``kick_behind_word``                        a negative kick moves the next instant from
                                               at or after a word's start to before it
   ``instant_in_history``                      a taken instant lies before sample 0 of its
                                               word (n below 0)
   ``kick_limited``                            a kick is cut at the minimum gap behind the
                                               previous instant
   ``time_clamped``                            t is clamped at ``NCO_TIME_MIN``
   ``fifth_instant``, ``two_in_one_interval``  a word forms five instants, or two of its
                                               instants share a sample interval
   ``switch``, ``boundary_carried``            a word forms bit B, and B is carried into the
                                               next word
   ``junction_below_one_sample``               the gap from B-1 to B is below one sample
   ==========================================  =============================================

The threshold detector is split in two calls because the erasure flag of a word depends
on the lock state in the clock in which the word leaves on ``decision_o``. ``top.Top``
calls ``delay`` in that clock with ``TimingLoop.lock_state`` of that clock. The
``lock_state`` handed to the framer is the kind of the word, the state that the timing
loop reached with the same decision word. ``TimingLoop.word_kind`` gives the kinds in word
order and checks that each belongs to the framer's word, and a word that finds no kind
after a reset is an acquisition word. The ``nco_index`` and ``mode_ctrl`` (a
``regs.ModeCtrl``) are the values on the framer's ports in the clock of the word.

Built with ``cfg`` of ``None``, the timing loop works from an all-zero working copy, as
the unit does until its first load. A soft reset in clock t withdraws the NCO update and
the pulses of the word that arrived in clock t - 1, because that word is still in the
filter stage. ``soft_reset`` returns the withdrawn ``(clock, NcoCtrl)`` pairs, and
``control(clock)`` gives what ``nco_ctrl_o`` shows in a clock after any withdrawal. A sync
event in a clock after ``switch_now`` is kept for the next word, while one in the clock of
``switch_now`` or earlier is cleared with the restart.

The no-progress timer counts 4 bits for every word that the loop processes in FREQ_ACQ or
PHASE_ACQ without a hold, and an accepted stage-2 distance, TRACK or a restart clears it.
When it reaches ``ACQ_TIMEOUT`` the loop restarts from the nominal period in FREQ_ACQ and
raises ``acq_restart``. ``restart`` (``restart_i``) queues a request that the next
processed word takes the same way. A restart that meets a freeze request leaves the loop
in HOLD, and HOLD then returns to FREQ_ACQ. The residual of each word carries ``lost``,
set on a loss of lock and on every restart. HOLD_EXPIRED returns to PHASE_ACQ only when
the hold came from TRACK, and otherwise to the acquisition state it came from.

The defect model keeps the marks of each word by its index until ``mark`` asks for them,
and a defect start ORs its pre-guard into the marks of the words before it. The marking
stage therefore depends only on each word being marked after the word that holds its last
pre-guard bit has been pushed, which the latency of the defect page guarantees.
``defect.erased_bits`` states the interval rule of the page on its own, for tests. A
raised dropout flag stays up while the envelope swing is below ``DROPOUT_LEVEL`` +
``DROPOUT_HYST``, and a raised bright flag while the bottom envelope is above
``BRIGHT_LEVEL`` - ``BRIGHT_HYST``. The
asymmetry model keeps its working copy and its accumulator as histories of (first clock
seen, value), because a decision word changes A at the end of its clock while a bit word
of the same clock still sees the old baseline. The caller may hand the two in either order
within a clock.

``freeze`` of the equalizer and Viterbi models is the OR of the software freeze bit and
the defect freeze in the clock of the word. The equalizer needs the decision word of input
word j before the arrival of word j + 7, which the threshold detector's latency of 2 words
and 2 clocks always gives, and it stops with an error when one is missing. The Viterbi
model keeps path metrics exactly and subtracts their minimum after every word, which
decides every comparison as the modulo compare does while the spread bound holds. It
records the largest spread (``spread``, bounded by 5 x 4080 on the Viterbi page) and the
largest candidate (``candidate_spread``), and ``test_detectors.py`` checks both.

Top level
~~~~~~~~~

``top.Top(config_lines, ready)`` applies a ``config.txt`` the way the testbench does
(:doc:`test_plan`, Top-level testbench), so ``load_active`` is high in clock 0 and the
first word out of the FIFO carries the discontinuity flag. A ``TIMED`` write at clock c
acts on ``soft_rst_i``, ``load_active``, ``switch_now`` and ``ARMED`` from clock c + 2.
``ready`` is the optional ``ready.txt`` (``tready`` per stream clock, high after its end).

``Top.run(valid, codes)`` computes the front end for the whole stream at once and steps
the bit domain in global clock order. Bit-domain words wait in a heap keyed by the clock
in which they reach the next unit, and at equal clocks an upstream unit is stepped first.
Framer and lock-quality events (syncs, frame loss, the switch request, ``switch_done``,
verdicts and re-init requests) wait in the same heap until their clock. A word or event
made before a soft reset rose and due after it is dropped, as the reset empties every
pipeline. A command switch empties only the framer and the front end, so framer words and
events made before ``switch_now`` and due after it are dropped as well.
A restart request of the lock-quality check travels through the heap like the other
events and reaches the timing loop as ``restart_i``. ``quality_restart`` and
``acq_restart`` feed ``CNT_QUALITY_RESTART``, ``CNT_ACQ_RESTART`` and interrupt bits 16
and 17. ``regs`` applies the clamps of :doc:`interface` at write, so an entry written with
``CROSS_SHIFT`` 0 is stored with 6.
``top.run_case(directory)`` reads the case files and writes ``expect.txt``,
``reads.txt`` and ``decisions.txt``. ``Top.trace`` keeps the NCO control words and every
event with its clock.

Between the interpolator and the framer the model follows the detector paths of
:doc:`datapath`, and every unit runs whatever the mode entry selects, as in the RTL. The
interpolator's word goes to the defect detector and to the asymmetry unit. The limited
word feeds the threshold detector, and the corrected word the adaptive equalizer, whose
output feeds the Viterbi detector. The undelayed decision word takes its crossings in the
clock in which it leaves (``Detect.crossings``, after the loads of that clock), and then
goes to the timing loop, the baseline loop, the lock-quality check and the equalizer's
reference, and its delayed copy meets the Viterbi word of the same index at the detector
select. The model stops with an error when the two do not meet in one clock. The select's
word then passes the defect detector's marking stage to the framer. The defect state and
``ADAPT_CTRL`` are kept as levels over clocks, so the timing loop (``hold_req``), the
equalizer, the Viterbi levels and the baseline loop each read them in the clock of their
own update. A soft reset written after the NCO's front-end switch pulse of an armed switch
completes the switch, as the interface page states, so the new entry is loaded when the
reset ends.

The FIFO model jumps over the clocks in which it is empty, and the NCO looks each period
up once per clock and word and skips the kick limit when no negative kick is waiting.

An ``expect.txt`` line holds ``tdata`` (8 hex digits), ``tuser`` (11 hex digits, the 43
bits of ``axis_user_t`` with ``frame_error`` between ``count`` and ``discontinuity``) and
``tlast``. The testbench compares the whole of ``tuser`` on every beat and names the first
field that differs.

Quality monitor
~~~~~~~~~~~~~~~

``qmon.QualityMonitor`` follows :doc:`units/qmon` clock by clock. It is not stepped while
the top model runs. The top model records what reaches the monitor (each tap word, the
decided bits at the framer input, the timing loop's phase errors, the Viterbi margins,
the ``defect_start``, ``lock_lost`` and ``slip`` events and every access to 0x0500 to
0x05FF and 0x1000 to 0x1FFF, which ``RegisterFile`` forwards), and ``run()`` replays them
in clock order once the stream is done. Each input is taken in the clock in which the top
model produces it, because :doc:`datapath` states no latency from a unit to the monitor.
An access counts from the clock of its access phase. Setup writes, which come before the
stream, are placed two clocks apart at negative clocks.

``reads.txt`` holds the read-back that the testbench checks with ``+reads``, one ``READ
addr value mask error`` line per register. ``tests/test_qmon.py`` replays the stimulus of
the monitor's unit generator through this model and compares every read and
``capture_done_o`` with that generator's own expectation, on every case except the
mid-stream reset and the narrow bins.

Independent references
----------------------

Floating-point bound
~~~~~~~~~~~~~~~~~~~~

``sw_model.float_ref`` is an independent floating-point path with the front end in
floating point (SciPy's ``lfilter``), the parabolic interpolator evaluated at the true
bit instants of the truth (bit centres for PR(a,b,a), bit edges with decisions on
mid-points for PR(a,b,b,a)) and a plain slicer. It has ideal timing and no RLL
correction. The test ``test_bit_true_within_float_bound`` requires the bit-true
transition error rate among non-erased bits to stay within twice the float path's rate
plus 1e-3 on 60,000-bit noisy streams, with no slip.

Floating-point MLSE
~~~~~~~~~~~~~~~~~~~

``sw_model.mlse`` is an independent bound on the detector chain and uses none of the
bit-true units. The front end runs in floating point (``float_ref.front_end``, SciPy
``lfilter``), and the parabolic interpolator is evaluated at the true sampling instants of
the truth, bit centres for PR(a,b,a) and leading bit edges for PR(a,b,b,a). An 11-tap
equalizer is fitted by least squares (SciPy ``lstsq``) to the target of the true bits over
the first 20,000 bits of the stream. The Viterbi detector runs in floating point on the
same six states and ten branches with the ideal levels of a and b and squared-error
metrics, in blocks of 4,096 bits with 96 bits of overlap on each side, which are thrown
away.

``mlse.Errors`` counts NRZ bit errors and gives a Clopper-Pearson interval.
``accuracy.py`` runs both chains on the same channel streams, as described with its
results in :doc:`accuracy`.

Unit generators
~~~~~~~~~~~~~~~

Each unit generator in ``dv/units`` holds its own implementation of the unit page, written
apart from this model, and also replays its stimulus through the matching class of this
model. It prints the first differences and stops when the two disagree, so a unit test
runs only on expected values that both give. ``adeq.replay`` and ``viterbi.replay`` serve
the equalizer and Viterbi generators, the Viterbi one including the detector select.
The equalizer, Viterbi, defect detector, framer and interpolator generators replay every
output of every case, including the re-init cases, the equalizer's error export, the
envelope mid-point and the framer's quality verdicts. The asymmetry generator still skips
the replay of a case with baseline re-init requests, and prints that it did.
``test_equalizer_agrees_with_the_unit_generator`` and
``test_viterbi_agrees_with_the_unit_generator`` run the same comparison in ``make model``.

Lock and slip measurement
-------------------------

``measure.py`` lines up the output transitions (the first ``count`` bits of each beat)
with the transmitted transitions. It takes windows of 256 output bits, finds the offset
of the first window by correlation over +/-4096 bits and follows it within +/-48 bits.
A change of offset is a slip, placed at the split point with the fewest mismatches. After
a beat with the discontinuity flag the offset is searched afresh and the jump is not a
slip. A window with under a quarter of its bits unerased is not aligned alone. Its
unerased bits take the offset of the nearer aligned neighbour on their own side of a
discontinuity. The last window before the end or a discontinuity can be short, and one of
under 64 bits keeps the offset it has, because a few bits also match at other offsets by
chance. Its mismatches count as errors, so a slip there is not lost. Every bit of a packet whose last word carries ``frame_error`` counts as
erased, because the ECC discards such a frame.

A frame whose ``tlast`` word has not left when the stream ends has no verdict yet, and
the ECC must hold a frame until its last word says whether to discard it (:doc:`interface`,
Erasures and frame errors). So the unerased bits of that one open frame are aligned but
not judged. They are counted as ``open_bits`` and left out of ``silent_errors``,
``unaligned_bits``, the silent windows and the frame counts. An open packet that is not a
frame is judged as usual, because the framer erases every bit outside a frame. For
example, ``top_train_3_DVD4_3`` ends with 32 unerased bits of a frame opened by a sync found
at d = 0. They are too few to be aligned alone, and the offset from before the relock,
13 bits away, would make 9 of them read as wrong.

A loop that loses lock and locks again moves the output by some bits, and the framer frames
afresh. An offset change counts as no slip when an unframed packet (frame lock lost) lies
between the last unflagged bit before it and the first one after it. The frame in
progress at the loss closed with ``frame_error``, the new framing is erased until it is
confirmed, and every frame on either side is judged by ``misframed_unflagged``. Without this
rule the count would depend on whether the relock's erasures fall within 600 bits of a
defect. In ``top_train_3_DVD4_7`` the loop loses lock inside the dropout train and frames
again 4 bits away, and every bit between the two alignments is erased or under
``frame_error``.

==========================================  ================================================
Figure                                      Definition
==========================================  ================================================
``lock_bits``                               lock time, the channel bit from which the timing
                                            loop stays in TRACK or HOLD and its decisions
                                            stay aligned with the transmitted bits (below)
``first_unflagged_bits``                    channel bit of the first output bit after the
                                            last erasure that no defect explains (a defect
                                            explains erasures within 600 bits of it). The
                                            unerased bits of a ``frame_error`` packet and
                                            the fill of a slipped frame count as
                                            explained, but erased bits inside a
                                            ``frame_error`` packet do not.
``slips``                                   offset changes after the first unflagged bit,
                                            except a change across a loss of frame lock
                                            (below)
``silent_errors``                           non-erased output bits that differ from the
                                            truth, plus non-erased bits that never line up
                                            with it
``silent_error_bits``                       transmitted-bit index of the first 64 of those
                                            wrong bits
``erased_fraction``, ``erased_after_lock``  share of erased output bits overall and after
                                            the lock bit
``open_bits``                               unerased bits of a frame still open at the end
                                            of the stream, which are not judged
``frames``, ``misframed``                   output frames that line up with the truth, and
                                            those among them whose first bit is not a
                                            transmitted frame start
==========================================  ================================================

The lock time needs the timing loop's state, which the output does not carry. So
``top.run_case`` writes ``decisions.txt``, one line per framer-input word with its lane-0
index, the lock state with which the timing loop processed it (from its residual) and its
four decided NRZ bits. The RTL matches the model beat for beat, so these states are also
the RTL's. ``measure.py`` cuts the decisions into windows of 256 bits after the last index
restart (a reset or a command switch), finds the final offset and polarity from the last
window that matches at least 80 % anywhere in the stream, and calls a window aligned when
its best offset within +/-48 bits is the final one and at least 80 % of its bits match
there. Windows within 600 bits of a defect are not judged, so a HOLD through a dropout
keeps the lock. The lock time is the later of the word after the last one outside TRACK
and HOLD and the end of the last window that is not aligned. Without ``decisions.txt`` it
is None, and a lock target then fails. The first unflagged bit is judged only where a
test states its own figure (``top_switch_reset_after`` and ``top_switch_reset_before``,
the third frame start after the switch boundary).

A stream with defects in its truth also gets the figures of the defect-recovery target,
taken per defect and reported for the worst one. A defect is a run of bits marked
``defect`` in ``truth.txt``, from its first bit f to its last bit l.

========================  ==================================================================
Figure                    Definition
========================  ==================================================================
``defect_length``         l - f + 1 of the longest defect
``defect_resume_bits``    bits from l + 1 to the first output bit after l that is not erased
                          and starts a run of at least 256 bits that are not erased (or
                          reaches the end of the stream)
``defect_silent_errors``  output bits from f to l that are in error and not erased
``defect_slips``          offset changes from the first output bit at or after f to 256 bits
                          past the resume point
========================  ==================================================================

The target of the requirements is then ``defect_slips`` = 0, ``defect_resume_bits`` of
at most 300 and ``defect_silent_errors`` = 0 for a dropout of up to 500 bits. We ask for
a run of 256 bits so that a single bit that escapes the post-guard does not count as
resumed. A case that names one of these targets and has no defect in its truth fails,
because the figure is missing.

Silent-failure judgement
~~~~~~~~~~~~~~~~~~~~~~~~

A stream fails silently when any of the figures below is above zero. Isolated errors at
the operating point are left to the accuracy target, which is why a window needs four
errors. A case may set its own count in ``case.json`` (``silent_burst``). The streams at
a row's operating point use 16, because there the Viterbi with ideal timing already
leaves up to 8 errors in 256 bits.

=======================  ===================================================================
Figure                   Definition
=======================  ===================================================================
``misframed_unflagged``  closed frames that leave at least one bit unerased and either start
                         off a transmitted frame start, hold an unerased bit of the next
                         transmitted frame, or end before their transmitted frame without
                         the ``slip`` flag
``silent_windows``       disjoint stretches of 256 output bits, each starting at an unerased
                         error, that hold at least ``silent_burst`` unerased errors
``silent_failures``      ``slips`` + ``misframed_unflagged`` + ``silent_windows``
=======================  ===================================================================

Switch checks
~~~~~~~~~~~~~

``check_case.py`` runs ``measure.py`` on a case and adds two figures. ``lost_bits`` and
``duplicated_bits`` sum the alignment changes within 256 bits of a switch bit, up for a
lost bit and down for a repeated one. It then compares the corner counts that
``gen_case.py`` took from the model run (``corners`` in ``case.json``) with the least
counts the scenario needs (``corner_targets``), so a case that misses its corner fails
rather than passing without testing it. The first boundary counts as skipped when the B
that the framer sends lies one frame beyond a frame start within ``SWITCH_LEAD_BITS`` of
the NCO either way.

Test cases
----------

.. table:: Scenarios of ``gen_case.py``

   ===================================  ========================================================
   Scenario                             Stream and programming
   ===================================  ========================================================
   ``clean``                            no noise, 0.4 % offset
   ``noisy``                            24 dB, -0.8 % offset, 0.3 % modulation
   ``pinned``                           30 dB, amplitude 0.62 with offset, 0.3 % of codes pinned
                                        at 0 or 255
   ``gaps``                             30 dB, a quarter of the clocks are bubbles
   ``overflow``                         30 dB, ``ready.txt`` holds ``tready`` low for 400 and
                                        700 clocks
   ``lock``, ``lock_slow``              +2 % or -2 % offset, 0.5 % modulation over 50,000 bits,
                                        26 dB, lock targets
   ``dropout``, ``bright``              28 dB, a 500-bit dropout or bright defect in the middle,
                                        defect-recovery targets
   ``soft_reset``                       ``DP_RESET`` set at 40 % of the stream for 64 clocks
   ``switch_frame``, ``switch_target``  entry 1 holds another row with the same D (same or other
                                        target), and a frame-boundary switch is armed about 450
                                        bits ahead of a frame start past the middle, where the
                                        stream changes row
   ``switch_command``                   a command switch to another D = 1 row in mid-stream,
                                        where the stream changes row
   ``switch_soft_reset``                a frame-boundary switch is armed and ``DP_RESET``
                                        follows 40 clocks later, so the switch is cancelled and
                                        the stream keeps its row
   ``sync_run``                         the ``lock`` stream with an 11T data run next to half of
                                        the syncs, lock targets and no misframed frame (CD rows)
   ``random``                           a random row (``--row random``), offset, modulation,
                                        noise, bubbles and asymmetry
   ``kick``                             1 % offset, 0.5 % modulation over 20,000 bits, 26 dB and
                                        30 % bubbles. Without bubbles a kick, which reaches the
                                        NCO a fixed number of clocks after its bits, never lands
                                        right after a word's advance at CD 1x.
   ``switch_ratio``                     entry 1 holds DVD1, and the switch is armed 450 bits
                                        ahead of the first frame start past the middle, where
                                        the stream changes row (for CD2, a period ratio of 3)
   ``switch_round_trip``                entry 1 holds the row with the other PR target and its
                                        levels, and the stream switches at a frame start a third
                                        into it and back two frames later, at the same rate
   ``switch_late_arm``                  the switch is armed when the ADC word holding the bit 40
                                        bits before a frame start arrives, within
                                        ``SWITCH_LEAD_BITS`` of the NCO, so the stream changes
                                        row one frame later
   ``switch_reset_*``                   a frame-boundary switch from DVD1 to CD8 and a soft
                                        reset of 64 clocks, placed by a first model run between
                                        ``fe_switch`` and ``switch_done`` (``_after``, the new
                                        row is kept) or between ``switch_ack`` and
                                        ``fe_switch`` (``_before``, the switch is cancelled)
   ``vit_*``, ``adapt_*``               the streams above with the Viterbi detector selected, or
                                        with the adaptive loops at their limits or frozen under
                                        traffic (:doc:`test_plan`)
   ``defect_*``, ``dropout_sync``       dropouts on a sync, back to back, past the hold limit or
                                        during acquisition
   ``asym_*``, ``clean_frames``         marks 10 % long or short and DC steps at several
                                        baseline settings (``_vit`` with the Viterbi selected),
                                        and a clean stream written with both baseline shifts 0,
                                        which the registers store with ``CROSS_SHIFT`` 6
   ``op_lock``, ``op_dropout``          the row's operating point (10.96 dB on DVD8, 10.41 on
                                        BD4, 11.76 on ARC) with the Viterbi selected, +2 % and
                                        0.5 % modulation, and for ``op_dropout`` a 500-bit
                                        dropout in the middle
   ``op_14db``                          14 dB with a 0.2 % offset and the Viterbi selected
   ``lqc_baseline20``, ``lqc_dc_step``  30 dB, 0.4 % offset, either detector. A step of 5 codes
                                        with the baseline frozen 200 bits ahead of it (20 units
                                        off to the end), or a DC step of 10 codes that the
                                        baseline must follow
   ``false_match``                      an exact copy of the sync 400 bits after the bit sampled
                                        when the loop enters TRACK (found by a first model run),
                                        with the real syncs from 400 bits before that bit up to
                                        the copy broken. ``gen_case.py`` stops when the framer
                                        does not frame on the copy.
   ``sweep_<condition>_<step>``         one point of the silent-failure sweep (:doc:`accuracy`),
                                        with its channel, stress and mode fields. The condition
                                        is ``zero``, ``plus`` or ``minus`` (offset 0, +2 % or
                                        -2 %), ``long``, ``short``, ``dc``, ``dropout`` or
                                        ``bright``, and the step is the SNR from the row's
                                        operating point (``m3`` to ``p6`` dB, ``clean`` for no
                                        noise). A stream of one seed is the sweep's stream of
                                        that seed.
   ===================================  ========================================================

The defect streams (``dropout``, ``bright``, ``defect_*``, ``dropout_sync`` and
``op_dropout``) program ``ATTACK_SHIFT`` 1, ``DECAY_SHIFT`` 2 and ``BRIGHT_LEVEL`` 200,
and ``defect_back`` also ``HOLD_LIMIT`` 1,200. They keep the row's dropout level,
hysteresis and guards. A case of the operating point carries ``silent_burst`` 16 in
``case.json``, and a sweep case 17, because the sweep fails a window only above 16 errors.

``dv/model/vit_cases.py`` writes Viterbi cases of its own in the same way (among them
``vit_backpressure``, ``vit_limits`` and ``vit_freeze_leak``). ``make test`` does not use
it.

Model tests
-----------

``make model`` collects 148 tests, and on this release all 148 pass.

=======================  =====  ==============================================================
File                     Tests  What they check
=======================  =====  ==============================================================
``test_channel.py``      13     frames and run lengths, a unique sync, the ``sync_run``
                                placement, bubbles and switches at cell edges
``test_units.py``        33     the field map against ``sw_pkg.sv`` and the worked examples
                                and exact rules of the front end, threshold detector (with
                                the zero crossings of a word and their target at a tagged
                                word), timing loop and framer pages (run detector, neighbour
                                rule, flywheel through HOLD, PHASE_ACQ retry limit, phase
                                errors to the quality monitor)
``test_interp.py``       13     latencies, kick limits, switch gaps and the carried fifth
                                instant
``test_defect_asym.py``  20     the defect and asymmetry examples, the defect interval rule,
                                the dropout and bright hysteresis, the crossing term's TRACK
                                gate and the digital-sum gate
``test_detectors.py``    18     the equalizer and Viterbi pages, both models against their
                                unit generators with their re-init requests, and the CI
                                subset of :doc:`accuracy`
``test_lqc.py``          9      the worked example of :doc:`units/lqc`, used lanes, the
                                mean-square scale, pending re-inits, the re-init at a loss of
                                lock, the envelope mid-point, the crossings of a decision word,
                                the escalation to one restart and the settle time after a
                                frame-boundary switch
``test_regs.py``         15     the clamps and joint rules of :doc:`interface`, the defect and
                                ``ASYM_CTRL`` clamps and their effect on the units
``test_measure.py``      5      the defect-recovery figures, the lock time and the silent
                                window count of a noise-limited case
``test_top.py``          5      a clean stream, determinism, the command switch and the float
                                bound
``test_qmon.py``         14     the quality monitor's examples and its unit generator's cases
``test_lock.py``         3      DVD1 from -2 % (seed 30) and the CD sync alias on CD8 and CD1
=======================  =====  ==============================================================

The ``test_lock.py`` streams cover two framer rules. An exact 32-bit DVD sync rarely survives a 2 %
rate error, so the acquisition run detector finds the sync's 14T-4T run pair within one
bit. The neighbour rule drops both matches of an exact pair 11 bits
apart, which the CD sync makes next to an 11T data run, so stage 2 of the frequency
detector never takes the distance from such an alias.

Open points
-----------

Where a page is silent or two pages differ, the model chooses as follows.

1. **Switch request timing.** The framer page does not say in which clock the request's
   IDLE state first sees the framing state of a word. The model evaluates the request on
   the word that makes the framer framed or first sees ``frame_switch_armed``, takes
   ``nco_index_i`` of that word's clock for every PREDICT step, and gives
   ``switch_req_o`` in clock t + 4 + (PREDICT steps). Only a boundary within a few bits of
   ``SWITCH_LEAD_BITS`` ahead of the NCO could be chosen differently from the RTL, and the
   generated switch cases arm about 450 bits ahead.
2. **``nco_index_o`` timing.** The value in clock t is the index after every word stepped
   before clock t.
3. **Timed writes.** The testbench drives the setup phase of a ``TIMED`` write in its
   clock, as ``dv/tb`` does, so effects start two clocks later.
4. **Top-level registers.** :doc:`interface` gives no latency between the ports and the
   units. ``adc_data_i`` goes straight to the front end and the framer straight to the
   FIFO, and the FIFO adds its own one clock to the port.
5. **Stage-2 pipeline and held words.** The timing-loop page calls the stage-2 stages
   word-gated without saying whether held words advance them. The model advances them on
   every processed word.
6. **Clock 0 of the interpolator.** Clock 0 is the clock of the first call that reaches
   the unit after a reset, which at the top level is the ``load_active`` of that clock.
   ``clamp_o`` therefore pulses after a reset only for sample words in clocks 3 and 4,
   which come at D = 1 and D = 2 without bubbles.
7. **Bubbles.** The generator pauses the channel during a bubble. A real ADC gap would
   lose samples, which no page covers.
8. **Pinned codes.** Codes pinned at full scale corrupt samples that only the defect
   detector can flag, so the ``pinned`` case has no silent-error target.
9. **Distance of the first sync event.** The first event after a reset or command switch
   (``first`` set) has its distance counted from index 0, as in the framer's unit
   generator and the RTL, so it carries its own index as its distance. The timing loop
   ignores it, and the framer page does not state it.
10. **Pending period without a clock.** ``set_pending`` carries no clock, so the pending
    period counts as written in the clock of the next call to the unit, and the idle
    pipeline's nominal register follows one clock later. At the top level the pending
    entry is locked from the arm onwards, so only the unit tests see this.
11. **A frame match that resolves after framing started.** In the word in which a
    *frame* match starts framing, a new match of the same word becomes P with the kind
    *frame*, because the kind follows the framing state before the word. When that P
    resolves it does nothing, because framing starts only while searching. The model drops
    it, and it still counts as the previous match for the neighbour test.
12. **A frame match that resolves in a holding word.** A *frame* match made in TRACK that
    resolves in the first word of a HOLD is dropped, and framing waits for the next sync
    after the hold.
13. **Tagged word with two match streams.** In the tagged word of a switch between a row
    with the run detector and one without, each lane takes its match from the source
    that its own ``acq_run_a`` selects.
14. **Freeze and the pre-guard.** ``freeze`` of a word is high when any of its own lanes
    is marked by the defect or its post-guard. Pre-guard marks ORed into earlier words do
    not raise it again, because those words have already been processed.
15. **Tag and later words in the defect and asymmetry units.** The tagged word uses the
    pending entry for the whole word, and the working copy is loaded from it for the
    words after, unless ``load_active`` or ``switch_now`` comes in the same clock.
16. **Baseline of a zero shift.** The asymmetry page sets A to 0 in every clock whose
    working copy has both shifts zero. The model clears A from the clock after the copy
    changes, so a bit word two clocks after the load is the first to see a baseline of 0.
    The lane-3 bit of the crossing term is taken from every valid decision word, frozen
    or not and whatever the shifts, because the page counts the transition
    into lane 0 whenever an earlier decision word has arrived. The crossing term's TRACK
    is the state on ``lock_state_o`` in the decision word's clock, which follows the word
    two clocks behind, so the word that takes the loop into TRACK and the word one clock
    after it still step without the term. Only the unit tests reach both shifts zero,
    because the registers store ``CROSS_SHIFT`` 6 at least.
17. **Decided words of the level adaptation.** The Viterbi page takes word k's own decided
    word from the survivor memory in clock A_{k+15}, but the error sums of word k need the
    decided words of indices I - 8 and I - 4 (words k - 2 and k - 1). The model forms the
    sums at the arrival of word k + 15, reading those decided words after the ACS of words
    k + 10 and k + 11, and updates at the arrival of word k + 16.
18. **Loads meeting a word or a tag.** A load on ``load_active`` or ``switch_now`` in the
    clock of an equalizer or Viterbi update is applied after the word of that clock. The
    taps and levels come out the same, because the load overwrites them and makes every
    earlier sample unusable.

Lock-quality check in the model
-------------------------------

The model follows :doc:`units/lqc` and the confirmation, frame-error and verdict rules of
:doc:`units/framer`. ``sw_model/lqc.py`` holds ``QualityCheck``, stepped once per
framer-input word, that is the word on ``detect_o`` of the defect detector with its
erasure marks, one clock after the detector select. A word is stepped when the word two
later arrives, because only then has the Viterbi formed its branch error. For each word
the check takes the word itself, the timing residual that the timing loop keeps per
decision word (``TimingLoop.residuals``), the LMS error word of the equalizer
(``AdaptiveEqualizer.errors``), the branch error word of the Viterbi
(``Viterbi.errors``) and the zero-crossing values of the threshold decision word of the
same index. The page pairs these by word order with equal indices, so looking them up by
index gives the same pairs. A missing residual never happens on the
streams we run. If it did, the word would count in ``Top.trace.missing_residuals`` and
read as FREQ_ACQ, which erases.

With the Viterbi selected both the mean and the mean square come from the branch error.
With the threshold detector the mean is taken over the zero-crossing values of the
decided transitions and the mean square over the LMS error. After a load, re-init or
restart, and after the tagged word of a frame-boundary switch, a failing window only
erases for 512 words. A failure after that time starts it again with a re-init (of the
taps and levels only when the mean square failed), and the next one requests one
acquisition restart (``quality_restart``). Later failures only erase until an unflagged
verdict, a load, a switch word or a tagged word rearms the restart. A residual with
``lost`` set re-initializes every adaptive loop and holds the window as acquisition.

Verdicts and re-init requests leave four clocks after the check takes their word and
travel through the event heap, so a soft reset drops them like any other word in flight.
The framer's back keeps the verdict queue and the confirmation copy, and erases every bit
that no verdict covers. The asymmetry unit, the equalizer and the Viterbi detector each
keep one pending request (a newer one ORs its flags and takes its index) and apply it
before the first word whose lane-0 index i has sd(i, index) >= 0.

Where the pages are silent or differ, the model chooses as follows.

===================  =======================================================================
Item                 Model
===================  =======================================================================
residual of a word   lock state with which the loop processed it, sum of its transition
                     errors saturated to 15 bits, its counted transitions, its short and
                     long raw runs. Held, blank and ignored words give zeros, and the word
                     ignored at a command switch gives FREQ_ACQ.
used lanes           lane i of a word counts when bit i of the selected source's ``used``
                     (the branch error, or the LMS error for the mean square of the
                     threshold path) is set and bit i of the framer-input word's ``erase``
                     is clear, so lanes inside defects and their guards and every lane the
                     threshold path erases outside TRACK contribute nothing. A crossing
                     counts under the same ``erase`` mask.
outstanding re-init  cleared by the first window that closes with sd(F, X) >= 0, judged or
                     skipped
===================  =======================================================================

Lock-quality calibration
~~~~~~~~~~~~~~~~~~~~~~~~

The residuals of the selected detector were calibrated on the model with
``dv/model/lqc_residuals.py``, which records every window of the top-level streams and
reports them per class. The streams, classes, tables and the limits they give
(``MEAN_LIMIT`` 12, ``MSQ_LIMIT`` 200, the settle time of 512 words) are on
:doc:`units/lqc` (Calibration).

Results on the model
--------------------

Lock and defect streams
~~~~~~~~~~~~~~~~~~~~~~~

Every row uses the recommended values of :doc:`units/lqc` (Recommended settings). The
first unflagged bit follows the lock by one to three frames, because framing confirmation
waits for a sync found at its flywheel position after the first sync in TRACK, and two
settle windows of 128 bits follow (see :doc:`units/lqc`, Erasures after lock).

.. table:: Lock tests of ``make test``, CI run of this release

   ==========================  =========  ===================
   Test                        Lock time  First unflagged bit
   ==========================  =========  ===================
   ``top_lock_CD8_ci``         984        1,847
   ``top_lock_slow_DVD8_ci``   1,165      3,154
   ``top_lock_slow_BD1_ci``    867        4,082
   ``top_lock_ARC_ci``         1,515      4,082
   ``top_lock_short_BD2_30``   1,979      4,082
   ``top_lock_short_BD4_35``   1,320      4,077
   ``top_lock_short_ARC_33``   1,896      5,564
   ``top_vit_lock_ARC``        3,552      5,998
   ==========================  =========  ===================

The last four are the slow seeds of the lock sweep (:doc:`accuracy`, Lock time on every
seed) and the archive lock stream with the Viterbi detector selected. Every defect stream
below meets its targets in the same run, and none leaves a slip, a misframed frame or a
window of errors unflagged. Resume is ``defect_resume_bits`` of ``measure.py``, the bits
from the end of the defect to the first unerased output bit.

.. table:: Resume after the defect, CI run of this release, bits

   =========================  ====================  =========================  ========
   Test                       Resume                Test                       Resume
   =========================  ====================  =========================  ========
   ``top_dropout_sync_CD24``  101                   ``top_dropout_BD2``        124
   ``top_dropout_sync_DVD8``  152                   ``top_dropout_DVD8``       124
   ``top_dropout_sync_BD4``   88                    ``top_bright_BD4``         123
   ``top_dropout_sync_ARC``   94                    ``top_defect_sync_DVD8``   139
   ``top_defect_back_DVD8``   97 (second dropout)
   =========================  ====================  =========================  ========

The frame-boundary switches without the Viterbi detector (``top_switch_ratio``,
``top_switch_round_trip``, ``top_switch_late_arm``, ``top_cd_sync_alias_37``) meet their
targets with no lost or duplicated bit, but the check fails windows after the switch and
erases much of their output (first unflagged bits on :doc:`units/lqc`, Verification). The
streams that miss a target are listed with their causes and figures in
``dv/known_failures.txt``.

Lock target over one million bits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make targets-model`` generates the one-million-bit stream of every lock row of
``make targets`` for both signs of the offset and on the seeds in ``LOCK_SEEDS`` (30 and
31), runs the model on it and measures the model's beats. It runs no RTL.

.. code-block:: sh

   nice make -j2 -k targets-model
   cat build/model_targets/lock_slow_DVD1_31/measure.json

The table comes from a model without the current dropout levels, the separate violation
counts of marks and spaces and the verdict queue of the timing loop, and has not been
rerun on the current design.

.. table:: Bits to lock on the model, 1,000,000 bits, 0.5 % modulation over 50,000 bits, 26 dB

   ====  =============  =============  =============  =============
   Row   +2 %, seed 30  +2 %, seed 31  -2 %, seed 30  -2 %, seed 31
   ====  =============  =============  =============  =============
   CD1   1,021          900            1,175          1,222
   CD8   933            665            857            1,021
   CD24  886            860            717            797
   DVD1  921            933            1,354          1,025
   DVD4  963            840            977            1,300
   DVD8  1,163          653            1,168          1,146
   BD1   685            909            681            1,034
   BD2   869            483            681            1,000
   BD4   1,367          1,157          828            872
   ARC   1,871          1,447          1,729          1,137
   ====  =============  =============  =============  =============

Every run locks within the 4,000-bit budget and has no slip and no misframed frame in its
million bits. With the threshold detector each archive stream of seeds 30 and 31 sends
one pair of wrong bits without an erasure flag, a transition moved by one bit in TRACK.
Noise explains each pair (:doc:`accuracy`, Noise errors of the threshold detector), and
the four streams fail ``measure.py`` and are listed in ``dv/known_failures.txt``. In the
run of the table ``make targets`` (seed 30, RTL against the same model) matched the model
beat for beat in all 20 rows.
