Bit-true model and channel generator
====================================

The Python package ``dv/model/sw_model`` holds one transaction-level model of the whole
block, from ADC words to AXI4-Stream beats, and the channel generator that makes the
streams it runs on. The model is written from :doc:`datapath`, :doc:`interface` and the
unit pages alone, by someone who has not read the RTL. Where a page was silent or
ambiguous we wrote down the question and the choice we made under `Open points`_. When
model and RTL disagree, the specification decides which one is fixed.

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
the model, ``expect.txt`` (plus ``ready.txt`` for the overflow case). ``measure.py``
compares the beats of ``expect.txt`` (or of another file given with ``--beats``) with the
truth, prints the figures below and exits non-zero when a target in ``case.json`` is
missed. ``make model`` runs the tests in ``dv/model/tests``.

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
places an 11T data run right before or right after a share of the syncs of the rows with
11T runs (CD and DVD), on a side drawn per sync, so that the CD sync also appears 11 bits
off (see `Open points`_).

.. list-table::
   :header-rows: 1

   * - Rows
     - Sync (transitions, first bit first)
     - Sync runs
     - ``pattern``, ``mask``, ``sync_len``
     - ``tolerance``
     - Data runs
   * - CD1, CD8, CD24
     - ``100000000001000000000010``
     - 11, 11
     - 0x00400801, 0x00FFFFFF, 24
     - 0
     - 3 to 11
   * - DVD1, DVD4, DVD8
     - ``10001000010000000000000100010001``
     - 4, 5, 14, 4, 4
     - 0x88800211, 0xFFFFFFFF, 32
     - 0
     - 3 to 11
   * - BD1, BD2, BD4, ARC
     - ``10010000000010000000010010001001``
     - 3, 9, 9, 3, 4, 3
     - 0x91201009, 0xFFFFFFFF, 32
     - 1
     - 2 to 8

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

.. list-table:: Arguments of ``channel.generate``
   :header-rows: 1

   * - Argument
     - Default
     - Meaning
   * - ``freq_offset``
     - 0.0
     - relative channel-rate offset (0.02 is 2 % fast)
   * - ``modulation``, ``modulation_period``
     - 0.0, 50000
     - peak relative rate modulation and its period in bits
   * - ``phase``
     - 0.0
     - bit position of the first sample
   * - ``snr_db``
     - None
     - long-run level over noise RMS at the ADC (None for no noise)
   * - ``asymmetry``
     - 0.0
     - mark-length change in bits, half on each edge
   * - ``amplitude``, ``dc``
     - 0.5, 0.0
     - long-run level and offset as fractions of the ADC half scale
   * - ``defects``
     - ()
     - ``(kind, start_bit, length_bits)`` with kind ``"dropout"`` (signal falls to 10 %)
       or ``"bright"`` (signal falls to 30 % and moves to +1.3)
   * - ``valid_gaps``
     - 0.0
     - probability that a clock is a bubble
   * - ``pinned``
     - 0.0
     - probability that a code is forced to 0 or 255
   * - ``switch``
     - None
     - ``(row, bit)`` or a list of them: the stream changes to that row at that bit, which
       starts with the row's sync. The same row again stands for a change of target alone.
   * - ``sync_run``
     - 0.0
     - share of syncs with an 11T data run next to them (CD and DVD rows)

A switch changes the rate at the left edge of bit B, as a disc does, because the cells
before B keep their old length. The centres of bits B-1 and B are then half an old and
half a new period apart. For example, from CD 2x to DVD 1x at D = 8 the gap is
(37.02 + 12.23) / 2 = 24.63 ADC samples. If this switch were sampled at cell centres and
the NCO placed B one old period after B-1, every later bit would come 1.55 samples (one
whole DVD bit) late. The switch tests count the bits that such an error loses or repeats
against ``truth.txt``, which holds every transmitted bit.

A bubble pauses the channel, so no bit is lost in it. Bubble clocks carry random codes,
so a design that does not gate on ``valid`` fails at once.

``truth.txt`` has one line per channel bit: transition, NRZ level, frame start flag and
defect flag.

Register values per row
~~~~~~~~~~~~~~~~~~~~~~~

``formats.values(row)`` gives every field of a row's mode entry and
``formats.mode_words(row)`` packs the 64 words. The nominal period ``PERIOD`` is
``round(2^19 / r)``, T_nom in input samples per bit with r from the rate table (559,241
for ARC and 4,852,721 for CD1). Gain is 64 and offset 0. The FIR is the low-pass
(64, 128, 64) for CD1, whose r is below 0.15, and the identity (tap 0 = 256) for every
other row. ``formats.find`` also knows CD2 (CD 2x at D = 8, r = 0.21609), which is no row
of the rate table and serves the switch test with a period ratio of 3. The timing-loop fields are the recommended values of the timing-loop page.
The framer window is 4 bits and ``miss_limit`` is 3. The CD and DVD rows take a sync
tolerance of 0 because legal data can lie one transition from their syncs (runs of 8, 3
and 11 bits on CD, and 4, 5, 9, 5, 4 and 4 bits on DVD), and with 1 a lone match on such
data starts a frame with no flag.

Two fields give wrong bits without an erasure when they leave a safe range. We measured
the ranges with ``sweep_field.py``, which runs one ``gen_case.py`` stream through the top
model for each value of one field and prints the figures of ``measure.py`` (``--set``
holds further fields at one value):

.. code-block:: sh

   PYTHONPATH=dv/model python3 dv/model/sweep_field.py --scenario vit_noisy --row BD2 \
       --seed 42 --field eq__mu_shift --values 3 4 5 6 7 8 10 12 14 16
   PYTHONPATH=dv/model python3 dv/model/sweep_field.py --scenario bright --row BD4 \
       --seed 54 --field defect__bright_level --values 25 50 100 128 150 200 225 250 300

.. list-table:: Safe ranges on the model, 20,000 bits
   :header-rows: 1

   * - Field
     - Streams
     - Safe range
     - Recommended
     - Outside the range
   * - ``MU_SHIFT``
     - ``vit_noisy`` on BD2 and DVD4, Viterbi selected
     - 7 to 16
     - 10
     - from 6 down the taps saturate, and most Viterbi bits are wrong and not erased
   * - ``BRIGHT_LEVEL``
     - ``bright`` on BD4, DVD8 and BD2
     - 50 to 225
     - 128
     - from 250 up a bright defect is seen past the pre-guard and bits in it leave
       unerased (14 on BD4 at 300), and at 25 ordinary DVD8 data is erased until bit
       18,518

The ``BRIGHT_LEVEL`` range holds for long runs at about +/-256 sample units, which the
default amplitude and gain give, and it scales with the amplitude. The defect streams of
``gen_case.py`` run with ``ATTACK_SHIFT`` 1, ``DECAY_SHIFT`` 2, ``DROPOUT_LEVEL`` 120 and
``BRIGHT_LEVEL`` 200, which lie inside the ranges. ``formats.py`` itself still programs
``BRIGHT_LEVEL`` 300 with ``ATTACK_SHIFT`` 2, ``DECAY_SHIFT`` 8 and ``DROPOUT_LEVEL`` 80,
which every stream without a defect uses. Changing these to the recommended values means
running every top-level test again, which was not done here (see `Open points`_).

The asymmetry page measures ``BASELINE_SHIFT`` and ``CROSS_SHIFT`` in the same way and
recommends 8 and 7. ``formats.py`` programs ``BASELINE_SHIFT`` 10 and ``CROSS_SHIFT`` 0 in
every row. With ``CROSS_SHIFT`` 7 in the rows two model tests fail, also with the term
held to TRACK. The asymmetry unit's freeze-and-off test loads a zero ``BASELINE_SHIFT``
and no longer sees A cleared, and the level-adaptation test on DVD8 at 11 dB with a
quarter bit of asymmetry sees 15 errors with frozen levels instead of at least 20,
because the term removes much of the asymmetry before the detector. The rows therefore keep 0 until the tests and the top-level streams
have been run again with the term.

Model structure and API
-----------------------

Every unit model is a class built from the decoded mode entry. It holds its own working
copy and its own state, and it is stepped by ``push`` once per valid input word. Clocks
are absolute: clock 0 is the first line of ``adc.txt``, which is the first clock after
``CTRL.DP_RESET`` is released. A word handed to ``push`` carries the clock at which it is
present at the unit's input port, and every word returned carries the clock at which it
is present at the unit's output port. A word-gated latency of n words means that an
output is returned only by the ``push`` that brings input word k + n, so a model never
steps an idle clock. Side inputs from other units (NCO control, sync events, switch
requests and acknowledges) are queued with the clock at which they appear on the
producer's port, and the consumer applies them in clock order against its own words.

.. list-table:: Methods every unit model has
   :header-rows: 1

   * - Method
     - Meaning
   * - ``Unit(cfg)``
     - state after reset and the ``load_active`` of clock 0, working copy from ``cfg``
   * - ``push(clock, word, ...)``
     - one valid input word, returns the output words it completes as ``(clock, word)``
   * - ``load(clock, cfg, restart=False)``
     - ``load_active``, or ``switch_now`` with ``restart=True``, in that clock
   * - ``soft_reset(clock)``
     - ``soft_rst_i`` rises in that clock
   * - ``set_pending(cfg)``
     - the entry that ``NEXT_MODE`` selects
   * - ``take_events()``
     - pulses and side outputs since the last call as ``(clock, name, value)``

``sw_model.words`` holds one dataclass per packed structure of ``rtl/pkg/sw_pkg.sv`` with
the same field names. Lane masks are integers with lane i in bit i and samples are tuples
of four signed integers. ``pack()`` gives the bit image of the packed structure and
``unpack(value)`` the reverse, so unit testbench files can carry hex fields.
``OutWord.expect_line()`` gives an ``expect.txt`` line. ``regs.decode(words)`` mirrors
``mode_decode`` and returns a ``ModeCfg`` with the sub-records ``fe``, ``nco``, ``detect``,
``tl``, ``framer``, ``asym``, ``eq``, ``vit`` and ``defect``, signed fields sign-extended.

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
     - ``push(clock, BitWord)``, ``delay(clock, DecisionWord, lock_state)``
     - ``DecisionWord`` list from ``push``, ``DetectWord`` list from ``delay``
   * - ``timing_loop.TimingLoop``
     - ``push(clock, DecisionWord, hold_req=0)``, ``sync(clock, SyncEvent)``,
       ``frame_lost(clock)``, ``lock_state(clock)``, ``control(clock)``,
       ``phase_error(clock)``
     - ``NcoCtrl`` list, events ``lock_acquired``, ``lock_lost``, ``hold_expired``, and
       ``phase_errors`` (clock to error on ``phase_err_o``)
   * - ``framer.Framer``
     - ``push(clock, DetectWord, lock_state, nco_index, mode_ctrl)``,
       ``switch_ack(clock)``
     - ``OutWord`` list, events ``sync``, ``sync_inserted``, ``switch_req``,
       ``sync_found``, ``frame_lost``, ``slip``, ``switch_done``, ``frame_locked``
   * - ``out_fifo.OutFifo(ready)``
     - ``push(clock, OutWord)``, ``dp_reset(clock, level)``, ``drain()``
     - beats in AXI order as ``(clock, OutWord)``, event ``overflow``
   * - ``defect.Defect``
     - ``push(clock, BitWord)``, ``mark(clock, DetectWord)``
     - ``DefectState`` list from ``push`` (clock t + 4), the ``DetectWord`` with the defect
       erasures ORed in from ``mark`` (clock t + 1)
   * - ``asym.Asym``
     - ``push(clock, BitWord)``, ``decision(clock, DecisionWord, freeze,
       frozen_by_software)``, ``baseline(clock)``
     - ``(clock, corrected, limited)`` of the held word from ``push``, two clocks after
       the word that releases it

The interpolator model keeps the period pipelines, the kick path and the operand
register as histories of their inputs, so it can give each word the values of exactly
the clocks the interpolator page names and still step once per word. ``corners`` counts
the cases the NCO tests aim at:

.. list-table:: Corner counts of ``interp.Interp``
   :header-rows: 1

   * - Name
     - Counted when
   * - ``kick_behind_word``
     - a negative kick moves the next instant from at or after a word's start to before it
   * - ``instant_in_history``
     - a taken instant lies before sample 0 of its word (n below 0)
   * - ``kick_limited``
     - a kick is cut at the minimum gap behind the previous instant
   * - ``time_clamped``
     - t is clamped at ``NCO_TIME_MIN``
   * - ``fifth_instant``, ``two_in_one_interval``
     - a word forms five instants, or two of its instants share a sample interval
   * - ``switch``, ``boundary_carried``
     - a word forms bit B, and B is carried into the next word
   * - ``junction_below_one_sample``
     - the gap from B-1 to B is below one sample

The threshold detector is split in two calls because the erasure flag of a word depends
on the lock state in the clock in which the word leaves on ``decision_o``. ``top.Top``
calls ``delay`` in that clock with ``TimingLoop.lock_state`` of that clock. The
``lock_state``, ``nco_index`` and ``mode_ctrl`` (a ``regs.ModeCtrl``) handed to the framer
are the values on its ports in the clock of the word.

The timing loop needs two more rules. Built with ``cfg`` of ``None`` it works from an
all-zero working copy, as the unit does until its first load, and it processes words with
that copy. A soft reset in clock t withdraws the NCO update and the pulses of the word
that arrived in clock t - 1, because that word is still in the filter stage. Its
``soft_reset`` returns the withdrawn ``(clock, NcoCtrl)`` pairs, and ``control(clock)``
gives what ``nco_ctrl_o`` shows in a clock after any withdrawal. A sync event in a clock
after ``switch_now`` is kept for the next word, while one in the clock of ``switch_now``
or earlier is cleared with the restart.

Each module has a standalone function for unit testbenches, which runs the class over a
whole stream with fixed side inputs: ``front_end.run(valid, codes, cfg)``,
``interp.run(sample_words, cfg, controls)``, ``detect.run(bit_words, cfg, lock_state)``,
``timing_loop.run(decisions, cfg, syncs)``, ``framer.run(detect_words, cfg)``,
``defect.run(bit_words, cfg, detect_words)``, ``asym.run(bit_words, cfg, decisions)``
and ``out_fifo.run(words, ready)``.

The defect model keeps the marks of each word by its index until ``mark`` asks for them,
and a defect start ORs its pre-guard into the marks of the words before it. So the
marking stage does not depend on the two paths being stepped in step, only on each word
being marked after the word that holds its last pre-guard bit has been pushed, which the
latency of the page guarantees. ``defect.erased_bits`` states the interval rule of the page
on its own, for tests. The asymmetry model keeps its working copy and its accumulator as
histories of (first clock seen, value), because a decision word changes A at the end of
its clock and a bit word of the same clock still sees the old baseline. The caller may
then hand the two in either order within a clock.

Top level
~~~~~~~~~

``top.Top(config_lines, ready)`` applies a ``config.txt`` the way the testbench does. It
writes ``CTRL.DP_RESET`` = 1, then the ``MODE`` and ``REG`` lines in file order, then
``CTRL.DP_RESET`` = 0, so ``load_active`` is high in clock 0 and the first word out of
the FIFO carries the discontinuity flag. A ``TIMED`` write at clock c has its setup phase
in clock c and its access phase in clock c + 1, so its effect on ``soft_rst_i``,
``load_active``, ``switch_now`` and ``ARMED`` starts in clock c + 2. ``ready`` is the
optional ``ready.txt`` (``tready`` per stream clock, high after its end).

``Top.run(valid, codes)`` computes the front end for the whole stream at once and steps
the bit domain in global clock order. Bit-domain words wait in a heap keyed by the clock
in which they reach the next unit, and at equal clocks an upstream unit is stepped first.
Framer events (syncs, frame loss, the switch request and ``switch_done``) wait in the same
heap until their clock. A word or event made before a soft reset rose and due after it is
dropped, as the reset empties every pipeline. A command switch empties only the framer
and the front end, so framer words and events made before ``switch_now`` and due after
it are dropped as well. ``top.run_case(directory)`` reads the case files and writes
``expect.txt``. ``Top.trace`` keeps the NCO control words and every event with its clock.

Between the interpolator and the framer the model follows the detector paths of
:doc:`datapath`. The interpolator's word goes to the defect detector and to the asymmetry
unit. The limited word feeds the threshold detector, and the corrected word the adaptive
equalizer, whose output feeds the Viterbi detector. The undelayed decision word goes to
the timing loop, the baseline loop and the equalizer's reference, and its delayed copy
meets the Viterbi word of the same index at the detector select. The model stops with an
error when the two do not meet in one clock. The select's word then passes the defect
detector's marking stage to the framer. The defect state and ``ADAPT_CTRL`` are kept as
levels over clocks, so the timing loop (``hold_req``), the equalizer, the Viterbi levels
and the baseline loop each read them in the clock of their own update. A soft reset
written after the NCO's front-end switch pulse of an armed switch completes the switch,
as the interface page states, so the new entry is loaded when the reset ends.

A one-million-bit stream takes about 35 s at the archive rate and about 2 minutes at CD
1x, where most of the time goes into the 2.3 million sample words of the NCO. The FIFO
model jumps over the clocks in which it is empty and only the ``DP_RESET`` level matters,
which gives the same beats and saves about 5 % at CD 1x. With the time-accumulator NCO,
100,000 bits at CD 1x take 11.9 s and at the archive rate 5.6 s. The NCO looks each
period up once per clock and word, and it skips the kick limit when no negative kick is
waiting, because that limit is always below zero.

The equalizer and the Viterbi detector reach the beats only through the detector select,
so the model runs them only when some mode entry selects the Viterbi detector
(``Top(..., full=True)`` runs them always). With every unit of the data path, 100,000
bits at the archive rate take 6.5 s with no entry selecting the Viterbi detector and
9.0 s with it selected.

Quality monitor
---------------

``qmon.QualityMonitor`` follows :doc:`units/qmon` clock by clock. Unlike the other
units it is not stepped while the top model runs. The top model records what reaches
the monitor (each tap word, the decided bits at the framer input, the timing loop's phase
errors, the Viterbi margins, the ``defect_start``, ``lock_lost`` and ``slip`` events and every access to 0x0500 to
0x05FF and 0x1000 to 0x1FFF, which ``RegisterFile`` forwards), and ``run()`` replays
them in clock order once the stream is done. Each input is taken in the clock in which
the top model produces it, because :doc:`datapath` states no latency from a unit to the
monitor. An access counts from the clock of its access phase. Setup writes, which come
before the stream, are placed two clocks apart at negative clocks.

``top.run_case`` also writes ``reads.txt`` with the settled monitor registers, the
window, the global counters and ``IRQ_STATUS``, one ``READ addr value mask error`` line
each, which the testbench checks with ``+reads``. ``tests/test_qmon.py`` replays the
stimulus of the monitor's unit generator through this model and compares every read and
``capture_done_o`` with that generator's own expectation, on every case except the
mid-stream reset and the narrow bins.

Floating-point bound
--------------------

``sw_model.float_ref`` is an independent floating-point path: the front end in floating
point with SciPy's ``lfilter``, the parabolic interpolator evaluated at the true bit
instants of the truth (bit centres for PR(a,b,a), bit edges with decisions on mid-points
for PR(a,b,b,a)) and a plain slicer. It has ideal timing and no RLL correction. The test
``test_bit_true_within_float_bound`` requires the bit-true transition error rate among
non-erased bits to stay within twice the float path's rate plus 1e-3 on 60,000-bit noisy
streams, with no slip.

.. list-table:: Error rates measured on 60,000 bits, seed 7, 0.4 % offset
   :header-rows: 1

   * - Row
     - SNR (dB)
     - Float path
     - Bit-true model
     - Bits to lock
   * - BD4
     - 17
     - 1.9e-3
     - 1.1e-3
     - 2,964
   * - DVD8
     - 16
     - 6.7e-5
     - 5.1e-4
     - 9,112
   * - CD8
     - 14
     - 0
     - 0
     - 867
   * - BD1
     - 17
     - 3.0e-4
     - 1.0e-4
     - 553

The accuracy target against a floating-point MLSE is measured separately, see
`Floating-point MLSE`_ and :doc:`accuracy`.

Adaptive equalizer and Viterbi detector
---------------------------------------

``adeq.AdaptiveEqualizer`` and ``viterbi.Viterbi`` follow the equalizer and Viterbi unit
pages and have the methods of every unit model. Both step once per valid word.

.. list-table::
   :header-rows: 1

   * - Class
     - Calls
     - Returns and events
   * - ``adeq.AdaptiveEqualizer``
     - ``push(clock, BitWord, freeze=False)``, ``reference(clock, DecisionWord)``,
       ``tap(k)``
     - equalized ``BitWord`` 4 clocks later
   * - ``viterbi.Viterbi``
     - ``push(clock, BitWord, freeze=False)``, ``levels``, ``accumulator``
     - ``DetectWord`` of the word 14 words earlier, 2 clocks later, event ``margin``
       (2 words and 3 clocks after its word)
   * - ``viterbi.DetectSelect``
     - ``output(threshold, decided, pending_detector)``, ``clock_edge(...)``
     - the framer's input word and the disagreement mask of one clock

``freeze`` is the OR of the software freeze bit and the defect freeze in the clock of the
word. The equalizer needs the decision word of input word j before the arrival of word
j + 7, which the threshold detector's latency of 2 words and 2 clocks always gives, and it
stops with an error when one is missing. ``adeq.run(corrected, decisions, cfg)`` and
``viterbi.run(equalized, cfg)`` run a whole stream for the unit testbenches.

The Viterbi model keeps path metrics exactly and subtracts their minimum after every
word, which decides every comparison as the modulo compare does while the spread bound
holds. It records the largest spread (``spread``, bounded by 5 x 4080 on the page) and the
largest candidate (``candidate_spread``), and ``test_detectors.py`` checks both.

The unit generators of both units (``dv/units/adeq/gen_vectors.py`` and
``dv/units/viterbi/gen_vectors.py``) hold their own implementations of the pages.
``adeq.replay`` and ``viterbi.replay`` read a generator's ``stim.txt`` and give the
expected lines from this model, the Viterbi one including the detector select
(``viterbi.DetectSelect``). The equalizer generator writes the model's lines and stops
when its own differ. ``test_equalizer_agrees_with_the_unit_generator`` and
``test_viterbi_agrees_with_the_unit_generator`` require the two to agree in every clock on
every case, and they do, with seed 1:

.. list-table:: Unit cases, model against generator
   :header-rows: 1

   * - Unit
     - Cases
     - Clocks
     - Result
   * - Equalizer
     - ``bubbles``, ``converge_aba``, ``converge_abba``, ``freeze_leak``, ``limits``,
       ``long``, ``reset``, ``switch``
     - 24,893 in all
     - agree in every clock
   * - Viterbi and detector select
     - ``bubbles``, ``clean_aba``, ``clean_abba``, ``freeze``, ``full_scale``, ``limits``,
       ``long``, ``noisy_aba``, ``noisy_abba``, ``reset``, ``switch``
     - 31,083 in all
     - agree in every clock

``dv/model/vit_cases.py`` writes top-level cases with the Viterbi detector selected
(``DETECTOR`` = 1) on the streams of ``gen_case.py``: ``vit_clean``, ``vit_noisy``,
``vit_backpressure`` (``tready`` high 60 % of the clocks), ``vit_switch_target``,
``vit_soft_reset``, ``vit_pinned``, ``vit_limits`` (``LEVEL_A`` and ``LEVEL_B`` 511,
alternating extreme initial taps, ``MU_SHIFT`` 0, ``THRESHOLD`` 1) and
``vit_freeze_leak`` (timed ``ADAPT_CTRL`` writes freezing taps and levels under traffic
with a leak). Their expected beats need the top model with the equalizer and the Viterbi
detector wired in, and the register model must know ``ADAPT_CTRL``, so they are written
with ``--no-expect`` until then.

Floating-point MLSE
-------------------

``sw_model.mlse`` is an independent bound on the detector chain. It uses none of the
bit-true units:

- the front end in floating point (``float_ref.front_end``, SciPy ``lfilter``) and the
  parabolic interpolator at the true sampling instants of the truth, bit centres for
  PR(a,b,a) and leading bit edges for PR(a,b,b,a);
- an 11-tap equalizer fitted by least squares (SciPy ``lstsq``) to the target of the true
  bits over the first 20,000 bits of the stream;
- a Viterbi detector in floating point on the same six states and ten branches with the
  ideal levels of a and b and squared-error metrics, run in blocks of 4,096 bits with 96
  bits of overlap on each side, which are thrown away.

``mlse.Errors`` counts NRZ bit errors and gives a Clopper-Pearson interval.
``accuracy.py`` runs both chains on the same channel streams. It is described with its
results in :doc:`accuracy`.

Lock and slip measurement
-------------------------

``measure.py`` lines up the output transitions (the first ``count`` bits of each beat)
with the transmitted transitions. It takes windows of 256 output bits, finds the offset
of the first window by correlation over +/-4096 bits and follows it within +/-48 bits.
A change of offset is a slip, placed at the split point with the fewest mismatches. After
a beat with the discontinuity flag the offset is searched afresh and the jump is not a
slip.

.. list-table::
   :header-rows: 1

   * - Figure
     - Definition
   * - ``lock_bits``
     - lock time, the channel bit from which the timing loop stays in TRACK or HOLD and
       its decisions stay aligned with the transmitted bits (see below)
   * - ``first_unflagged_bits``
     - channel bit of the first output bit after the last erasure that no defect explains
       (a defect explains erasures within 600 bits of it)
   * - ``slips``
     - offset changes after the first unflagged bit
   * - ``silent_errors``
     - non-erased output bits that differ from the truth, plus non-erased bits that never
       line up with it
   * - ``erased_fraction``, ``erased_after_lock``
     - share of erased output bits overall and after the lock bit
   * - ``frames``, ``misframed``
     - output frames that line up with the truth, and those among them whose first bit
       is not a transmitted frame start

The lock time needs the timing loop's state, which the output does not carry. So
``top.run_case`` writes ``decisions.txt`` into the case directory beside ``expect.txt``,
one line per framer-input word with its lane-0 index, the lock state with which the timing
loop processed it (from its residual) and its four decided NRZ bits. The RTL matches the
model beat for beat, so these states are also the RTL's. ``measure.py`` cuts the decisions
into windows of 256 bits after the last index restart (a reset or a command switch), finds
the final offset and polarity from the last window that matches at least 80 % anywhere in
the stream, and calls a window aligned when its best offset within +/-48 bits is the final
one and at least 80 % of its bits match there. Windows within 600 bits of a defect are not
judged, so a HOLD through a dropout keeps the lock. The lock time is the later of the word
after the last one outside TRACK and HOLD and the end of the last window that is not
aligned. Without ``decisions.txt`` it is None, and a lock target then fails.

The lock targets of the top-level tests (4,000 bits) apply to ``lock_bits``. The first
unflagged bit is judged only where a test states its own figure (``top_switch_reset_after``
and ``top_switch_reset_before``, the third frame start after the switch boundary), and the
defect-recovery figures stay on unflagged output bits.

A stream with defects in its truth also gets the figures of the defect-recovery target,
taken per defect and reported for the worst one. A defect is a run of bits marked
``defect`` in ``truth.txt``, from its first bit f to its last bit l.

.. list-table::
   :header-rows: 1

   * - Figure
     - Definition
   * - ``defect_length``
     - l - f + 1 of the longest defect
   * - ``defect_resume_bits``
     - bits from l + 1 to the first output bit after l that is not erased and starts a
       run of at least 256 bits that are not erased (or reaches the end of the stream)
   * - ``defect_silent_errors``
     - output bits from f to l that are in error and not erased
   * - ``defect_slips``
     - offset changes from the first output bit at or after f to 256 bits past the
       resume point

The target of the requirements is then ``defect_slips`` = 0, ``defect_resume_bits`` of
at most 300 and ``defect_silent_errors`` = 0 for a dropout of up to 500 bits. We ask for
a run of 256 bits so that a single bit that escapes the post-guard does not count as
resumed. A case that names one of these targets and has no defect in its truth fails,
because the figure is missing.

Test cases
----------

.. list-table:: Scenarios of ``gen_case.py``
   :header-rows: 1

   * - Scenario
     - Stream and programming
   * - ``clean``
     - no noise, 0.4 % offset
   * - ``noisy``
     - 24 dB, -0.8 % offset, 0.3 % modulation
   * - ``pinned``
     - 30 dB, amplitude 0.62 with offset, 0.3 % of codes pinned at 0 or 255
   * - ``gaps``
     - 30 dB, a quarter of the clocks are bubbles
   * - ``overflow``
     - 30 dB, ``ready.txt`` holds ``tready`` low for 400 and 700 clocks
   * - ``lock``, ``lock_slow``
     - +2 % or -2 % offset, 0.5 % modulation over 50,000 bits, 26 dB, lock targets
   * - ``dropout``
     - 28 dB, a 500-bit dropout in the middle, defect-recovery targets (``bright`` is the
       same with a bright defect)
   * - ``soft_reset``
     - ``DP_RESET`` set at 40 % of the stream for 64 clocks
   * - ``switch_frame``, ``switch_target``
     - entry 1 holds another row with the same D (with the same or the other target), a
       frame-boundary switch is armed about 450 bits ahead of a frame start past the
       middle, and the stream changes row at that frame
   * - ``switch_command``
     - a command switch to another D = 1 row in mid-stream, where the stream changes row
   * - ``switch_soft_reset``
     - a frame-boundary switch is armed and ``DP_RESET`` follows 40 clocks later, so the
       switch is cancelled and the stream keeps its row
   * - ``sync_run``
     - the ``lock`` stream with an 11T data run next to half of the syncs, lock targets
       and no misframed frame (meant for the CD rows)
   * - ``random``
     - a random row (``--row random``), offset, modulation, noise, bubbles and asymmetry
   * - ``kick``
     - 1 % offset, 0.5 % modulation over 20,000 bits, 26 dB and 30 % bubbles. A kick
       reaches the NCO a fixed number of clocks after the bits that caused it, so without
       bubbles it never lands right after a word's advance at CD 1x.
   * - ``switch_ratio``
     - entry 1 holds DVD1, a frame-boundary switch is armed 450 bits ahead of the first
       frame start past the middle, and the stream changes row there (meant for CD2, a
       period ratio of 3 with the same target)
   * - ``switch_round_trip``
     - entry 1 holds the row with the other PR target and its levels. The stream switches
       at a frame start a third into it and back two frames later, with the same rate.
   * - ``switch_late_arm``
     - the switch is armed when the ADC word holding the bit 40 bits before a frame start
       arrives. That start lies within ``SWITCH_LEAD_BITS`` of the NCO, so the stream
       changes row one frame later.
   * - ``switch_reset_after``, ``switch_reset_before``
     - a frame-boundary switch from DVD1 to CD8 and a soft reset of 64 clocks, placed by a
       first model run between ``fe_switch`` and ``switch_done``, or between
       ``switch_ack`` and ``fe_switch``. After it the stream keeps the new row, or the old
       one because the switch was cancelled.

``check_case.py`` runs ``measure.py`` on a case and adds two figures. ``lost_bits`` and
``duplicated_bits`` sum the alignment changes within 256 bits of a switch bit, up for a
lost bit and down for a repeated one. It then compares the corner counts that
``gen_case.py`` took from the model run (``corners`` in ``case.json``) with the least
counts the scenario needs (``corner_targets``), so a case that misses its corner fails
rather than passing without testing it. The first boundary counts as skipped when the B
that the framer sends lies one frame beyond a frame start within ``SWITCH_LEAD_BITS`` of
the NCO either way.

Results
-------

``make model`` runs 111 tests, and all of them passed in 91 s in the last full run of
``.ci/run`` on this release.

.. list-table:: Model tests
   :header-rows: 1

   * - File
     - Tests
     - What they check
   * - ``test_channel.py``
     - 13
     - the generator: frames and run lengths, a unique sync, the ``sync_run`` placement,
       bubbles and switches at cell edges
   * - ``test_units.py``
     - 28
     - the field map against ``sw_pkg.sv`` and the worked examples and exact rules of the
       front end, threshold detector, timing loop and framer pages, among them the run
       detector, the neighbour rule, the flywheel through HOLD and which words give the
       quality monitor a phase error
   * - ``test_interp.py``
     - 13
     - the latencies, kick limits, switch gaps and carried fifth instant of the
       interpolator page
   * - ``test_defect_asym.py``
     - 8
     - the defect and asymmetry examples and the interval rule of the defect page
   * - ``test_detectors.py``
     - 16
     - the equalizer and Viterbi pages, both models against their unit generators, and
       the CI-sized accuracy figures of :doc:`accuracy`
   * - ``test_measure.py``
     - 3
     - the defect-recovery figures of ``measure.py``
   * - ``test_top.py``
     - 5
     - the top model on a clean stream, determinism, the command switch and the float
       bound
   * - ``test_qmon.py``
     - 14
     - the quality monitor's examples and the cases of its unit generator
   * - ``test_lock.py``
     - 3
     - the two former lock misses (DVD1 from -2 % and the CD sync alias on CD8 and CD1)

Each unit generator in ``dv/units`` (front end, interpolator, threshold detector, timing
loop and framer) holds an implementation of the unit page written apart from this model, and it also
replays its stimulus through the matching class of this model. It prints the first
differences and stops when the two disagree, so a unit test runs only on expected values
that both give. The unit tests below were run with seed 1, each with its generator and
its testbench on the RTL.

.. list-table:: Unit tests with the cross-check
   :header-rows: 1

   * - Unit
     - Tests
     - Model and generator
     - RTL
   * - Front end
     - ``fe_clip``, ``fe_decim``, ``fe_fir``, ``fe_switch``, ``fe_reset``
     - agree
     - pass
   * - Interpolator
     - ``interp_burst``, ``interp_rates``, ``interp_kick``, ``interp_switch``,
       ``interp_reset``
     - agree
     - pass
   * - Threshold detector
     - the eight ``detect_*`` tests
     - agree
     - pass
   * - Timing loop
     - the ten ``timing_loop_*`` tests
     - agree
     - pass
   * - Framer
     - the fourteen ``framer_*`` tests
     - agree
     - pass
   * - Adaptive equalizer
     - the eight ``adeq_*`` tests
     - agree
     - pass
   * - Viterbi detector and detector select
     - the eleven ``viterbi_*`` tests
     - agree
     - pass

The framer testbench checks its output words and events in order only. Run with
``+trace``, every output word, sync event, framing pulse and ``switch_done`` of the fourteen
framer tests left the RTL in the clock the model gives it.

Every top-level test of ``dv/tb/top.mk`` that CI runs passed on the integration branch,
every beat of the RTL matching this model. After the CD sync tolerance became 0, the tests
on a CD row were run again with the RTL: ``top_cd8_clean``, ``top_cd24_noisy``,
``top_sync_run_CD8``, ``top_lock_CD8_ci``, ``top_kick_behind_CD1``, ``top_switch_ratio``,
the two new ``top_cd_sync_alias`` tests, and ``top_switch_reset_after`` and
``top_switch_reset_before``, which switch from DVD1 to CD8. The three random tests were
run as well (they draw BD4, DVD1 and ARC). Every beat matched and every measurement
passed. ``top_sync_run_CD8`` locks at 784 bits and ``top_lock_CD8_ci`` at 925 bits, with
no slip, unflagged error or misframed frame, and both lock at the same bits with a
tolerance of 1.

After the DVD sync tolerance became 0, the RTL ran every test of ``make test`` that
programs a DVD row (40 tests, the new ``top_dvd_sync_alias_85`` among them), the eight
switch pairs of ``make targets`` with a DVD row, the six DVD lock rows of ``make targets``
and ``top_defect_target_DVD1`` and ``top_defect_target_DVD8``. Every beat matched. Every
measurement passed except that of ``top_asym_dc_step_bypass_DVD8_shift8``, which stays a
known failure with the same figures. The DVD lock rows lock at the bits that the README
gives for a tolerance of 1 (944, 1,146 and 632 from +2 %, 1,208, 1,226 and 653 from -2 %),
and the defect targets resume after 69 bits. ``top_dvd_sync_alias_85`` fails its
measurement with a tolerance of 1 (RTL and model again beat for beat).

.. list-table:: NCO and CD sync tests, model beats against the transmitted stream (every beat of the RTL matched)
   :header-rows: 1

   * - Test
     - Bits to lock
     - Lost, repeated bits at the switches
     - Slips, silent errors, misframed
     - Corner reached
   * - ``top_kick_behind_ARC``
     - 846
     - no switch
     - 0, 0, 0
     - 6 kicks behind a word's start
   * - ``top_kick_behind_CD1``
     - 918
     - no switch
     - 0, 0, 0
     - 3 kicks behind a word's start
   * - ``top_switch_ratio``
     - 449
     - 0, 0
     - 0, 0, 0
     - bit B carried into the next word
   * - ``top_cd_sync_alias_37``
     - 450
     - 0, 0
     - 0, 0, 0
     - bit B carried, CD data one transition from the sync
   * - ``top_cd_sync_alias_33``
     - 706
     - 0, 0
     - 0, 0, 0
     - bit B carried, CD data one transition from the sync
   * - ``top_switch_round_trip``
     - 902
     - 0, 0 at both switches
     - 0, 0, 0
     - junction gap below one sample, a fifth instant carried
   * - ``top_switch_late_arm``
     - 711
     - 0, 0
     - 0, 0, 0
     - first frame start skipped for lack of lead
   * - ``top_switch_reset_after``
     - 16,975, after the reset
     - 0, 0, switch completed
     - 0, 0, 0
     - reset between ``fe_switch`` and ``switch_done``
   * - ``top_switch_reset_before``
     - 16,213, after the reset
     - switch cancelled
     - 0, 0, 0
     - reset between ``switch_ack`` and ``fe_switch``

The ARC and DVD4 rows of this table come from the integration branch and were not run
again. With a CD tolerance of 1, seeds 37 and 33 of the ``switch_ratio`` stream each
started three frames 129 bits before a transmitted frame start in TRACK, with no flag,
and ``check_case.py`` now fails such a frame (``misframed``).

The lock table below comes from ``make targets-model``, which generates the
one-million-bit stream of every lock row of ``make targets``, for both signs of the
offset and on the seeds in ``LOCK_SEEDS`` (30 and 31), runs the model on it and measures
the model's beats. It runs no RTL.

.. code-block:: sh

   nice make -j2 -k targets-model
   cat build/model_targets/lock_slow_DVD1_31/measure.json

.. list-table:: Lock target on the model, bits to lock, 1,000,000 bits, 0.5 % modulation over 50,000 bits, 26 dB
   :header-rows: 1

   * - Row
     - +2 %, seed 30
     - +2 %, seed 31
     - -2 %, seed 30
     - -2 %, seed 31
   * - CD1
     - 1,021
     - 900
     - 1,175
     - 1,222
   * - CD8
     - 933
     - 665
     - 857
     - 1,021
   * - CD24
     - 886
     - 860
     - 717
     - 797
   * - DVD1
     - 921
     - 933
     - 1,354
     - 1,025
   * - DVD4
     - 963
     - 840
     - 977
     - 1,300
   * - DVD8
     - 1,163
     - 653
     - 1,168
     - 1,146
   * - BD1
     - 685
     - 909
     - 681
     - 1,034
   * - BD2
     - 869
     - 483
     - 681
     - 1,000
   * - BD4
     - 1,367
     - 1,157
     - 828
     - 872
   * - ARC
     - 1,871
     - 1,447
     - 1,729
     - 1,137

Every run locks within the 4,000-bit budget and has no slip and no misframed frame in
its million bits. All but three have no silent bit error. ARC at +2 % (seeds 30 and 31)
and at -2 % (seed 31) has 2 silent bit errors each. They are threshold decisions in
TRACK at the archive density, not slips, and those three runs fail ``measure.py``. The
first 20,000 bits of the same streams with seed 32 lock at 661 to 1,871 bits with no slip
or error.

``make targets`` (seed 30, RTL against this model) was then run on the branch that holds
the new framer and the time-accumulator NCO in both. In all 20 rows every beat of the RTL
matched the model, so its figures are those of the seed-30 columns above. Every row
passes its measurement except ARC at +2 %, with the 2 silent bit errors named above.

These runs used the interpolator model just before its last change, which alters only
the kick limit while a switch is armed. The lock rows arm no switch, and the first
20,000 bits of the DVD1, CD8 and ARC rows (both signs, seeds 30 and 31) lock at the same
bit with the changed model.

Two framer changes closed the misses of the earlier table. DVD1 from -2 % with seed 30
locked at 8,706 bits, because an exact 32-bit DVD sync rarely survives a 2 % rate error,
so stage 2 of the frequency detector got no distance before the loop had settled on its
own. The acquisition run detector finds the sync's 14T-4T run pair within one bit, and
the same stream now locks at 1,354 bits. The other change is the neighbour rule for the
CD alias below. ``test_lock.py`` keeps both streams as model tests.

The ``sync_run`` scenario was run on the CD rows with seed 30, +2 %, 0.5 % modulation and
26 dB, over 60,000 bits (30,000 for CD8, the stream of ``top_sync_run_CD8``).

.. list-table:: ``sync_run`` on the model with the neighbour rule
   :header-rows: 1

   * - Row
     - Bits to lock
     - Slips, silent errors, misframed
   * - CD1
     - 711
     - 0, 0, 0
   * - CD8
     - 949
     - 0, 0, 0
   * - CD24
     - 523
     - 0, 0, 0

Before the neighbour rule CD8 locked at 5,696 bits with 82 silent bit errors and 6
misframed frames, because stage 2 took the distance from the alias of one sync to the
next and the framer started frames on the alias. The neighbour rule drops both matches of
such an exact pair, but not a lone match on CD data one transition from the sync (runs of
8, 3 and 11 bits), which a tolerance of 1 accepts. ``switch_ratio`` on CD2 with seeds 37
and 33 framed on such matches. With the neighbour rule a tolerance of 0 costs nothing,
because the exact alias pair is dropped anyway, so the CD rows now use 0. On the model,
the ``sync_run`` stream of ``top_sync_run_CD8`` and the stream of ``top_lock_CD8_ci`` lock
at the same bits (784 and 925) with 0 and with 1, and an earlier trial found the same for
the first 20,000 bits of every CD lock row (both signs, seeds 30 and 31). The ``sync_run``
table and the lock table above were measured with a tolerance of 1 on earlier models and
were not run again.

The DVD rows moved from 1 to 0 for the same reason. Legal DVD data can split the 14T run
of the sync into 9T and 5T, one transition from the sync. In the clean DVD8 stream of
``top_dvd_sync_alias_85`` the data at bit 723 has runs of 4, 5, 9, 5, 4 and 4 bits against
the sync's 4, 5, 14, 4 and 4, the first frame starts at bit 1,066, and with a tolerance of
1 the framer framed at bit 723. The flywheel then inserted two more frames 343 bits early
before the miss limit dropped frame lock, so the stream locked at 5,749 bits with 3
misframed frames and no flag. The tolerance acts only on the correlators, which the DVD
rows use in TRACK, so acquisition events still come from the run detector.

In the data of the channel generator (200 seeds of 100,000 bits per format) a window one
transition from the sync comes about once in 62,000 bits on DVD and once in 1,300 bits on
CD. BD data never came within one transition of the BD sync (129 windows at two), so
the BD and archive rows keep 1.

We measured both tolerances with ``sweep_field.py`` on streams of 20,000 bits, for
example:

.. code-block:: sh

   PYTHONPATH=dv/model python3 dv/model/sweep_field.py --scenario asym_clean_bypass \
       --row DVD8 --seed 85 --field framer__tolerance --values 1 0 \
       --set asym__baseline_shift=0

The ``clean`` stream has a 0.4 % offset and no noise, and ``asym_clean_bypass`` with
``BASELINE_SHIFT`` 0 adds 30 dB of noise to it. Both ran on seeds 80 to 109, and ``lock``
(+2 %) and ``lock_slow`` (-2 %) on seeds 30 to 39. A seed gives the same data on every row
and in both clean streams.

.. list-table:: Sync tolerance 1 against 0 on the model, 20,000 bits
   :header-rows: 1

   * - Stream
     - Rows
     - Runs with misframed frames at 1 (frames)
     - Runs with misframed frames at 0
     - Largest bits to lock at 1
     - Largest bits to lock at 0
   * - ``clean``, 30 seeds
     - DVD1, DVD4, DVD8
     - 2 (6), 2 (6), 2 (6)
     - 0, 0, 0
     - 5,873, 5,881, 5,894
     - 773, 962, 1,332
   * - ``asym_clean_bypass``, 30 seeds
     - DVD1, DVD4, DVD8
     - 2 (6), 2 (6), 1 (3)
     - 0, 0, 0
     - 5,873, 5,881, 5,749
     - 818, 1,026, 3,661
   * - ``lock``, 10 seeds
     - DVD1, DVD4, DVD8
     - 0, 0, 0
     - 0, 0, 0
     - 1,300, 2,045, 3,207
     - 1,300, 2,045, 3,207
   * - ``lock_slow``, 10 seeds
     - DVD1, DVD4, DVD8
     - 0, 0, 0
     - 0, 0, 0
     - 1,435, 3,299, 2,021
     - 1,435, 3,299, 2,021
   * - ``clean`` and ``asym_clean_bypass``, 30 seeds each
     - BD2, BD4, ARC
     - 0, 0, 0
     - 0, 0, 0
     - 878, 19,280, 6,736
     - 878, 19,280, 10,536
   * - ``lock`` and ``lock_slow``, 10 seeds each
     - BD2, BD4, ARC
     - 0, 0, 0
     - 0, 0, 0
     - 15,997, 4,571, 5,708
     - 15,997, 4,571, 5,708

Only seeds 81 and 85 misframe, and only at 1. Every DVD run has no slip and no silent
error at either tolerance, and all but those seeds lock at the same bit with both. The
BD and archive runs misframe at neither, and their lock misses come at both tolerances.
ARC ``clean`` with seed 80 locks at 6,736 bits at 1 and at 10,536 bits with one slip
at 0, and ``asym_clean_bypass`` on BD4 with seed 87 locks only at 19,280 bits, and
``lock`` on BD2 with seed 30, on BD4 with seed 35 and on ARC with seed 33 lock at 15,997,
4,571 and 5,708 bits. ARC gives 2 to 4 silent bit errors in five runs, the threshold
errors listed under the lock table above. These streams are shorter than those of
``make targets``, so they hold other data than the same seeds there.

Open points
-----------

Each entry gives the question, the choice the model makes, and whether it is a
disagreement between pages or between the pages and the targets.

1. **Switch request timing.** The framer page runs the request as a state machine that
   steps every clock, but it does not say in which clock IDLE first sees the framing
   state of a word. The model evaluates the request on the word that makes the framer
   framed or that first sees ``frame_switch_armed``, takes ``nco_index_i`` of that word's
   clock for every PREDICT step, and gives ``switch_req_o`` in clock
   t + 4 + (PREDICT steps). Only a boundary that lies within a few bits of
   ``SWITCH_LEAD_BITS`` ahead of the NCO could be chosen differently from the RTL. The
   generated switch cases arm about 450 bits ahead, so they never come close.
2. **``nco_index_o`` timing.** The model takes the value in clock t as the index after
   every word stepped before clock t.
3. **Timed writes.** The model assumes the testbench drives the setup phase of a
   ``TIMED`` write in its clock, as ``dv/tb`` does, so effects start two clocks later.
4. **Top-level registers.** :doc:`interface` gives no latency between the ports and the
   units. The model connects ``adc_data_i`` straight to the front end, the framer
   straight to the FIFO, and the FIFO to the port with its own one clock.
5. **Loads meeting the tag.** The threshold detector page says ``load_active`` and
   ``switch_now`` win over the tag in one clock. The model gives the tagged word's lanes
   from ``tag.lane`` the pending fields and applies the load to later words.
6. **Stage-2 pipeline and held words.** The timing-loop page calls the stage-2 stages
   word-gated without saying whether held words advance them. The model advances them
   on every processed word.
7. **Clock 0 of the interpolator.** The interpolator page counts its pipeline from clock
   0, the first clock after a reset, and makes the words of clocks 3 and 4 raise
   ``clamp_o``. The model takes clock 0 as the clock of the first call that reaches the
   unit after a reset, which at the top level is the ``load_active`` of that clock. So
   ``clamp_o`` pulses after a reset only for sample words in clocks 3 and 4, which come at
   D = 1 and D = 2 without bubbles.
8. **Bubbles.** The generator pauses the channel during a bubble. A real ADC gap would
   lose samples, which no page covers.
9. **Pinned codes.** Codes pinned at full scale corrupt samples that only the defect
   detector can flag, so the ``pinned`` case has no silent-error target yet.
10. **Distance of the first sync event.** The framer page gives no previous index for the
    first event after a reset or command switch, whose ``first`` flag is set. The
    timing-loop page ignores that distance. The model counts it from index 0, as the
    framer's unit generator and the RTL do, so the first event carries its own index as
    its distance. The framer page should state this.
11. **Period of the kick.** The kick path multiplies the kick by ``T_R(c)``, and the same
    paragraph reads ``T_R`` and ``T_X`` of the limit from the T field of the multiples
    registers. The model uses that field for the product as well. It differs from the
    pipeline's own T register only in the clock after a frequency update.
12. **Pending period without a clock.** ``set_pending`` carries no clock. The model takes
    the pending period as written in the clock of the next call to the unit, and the idle
    pipeline's nominal register follows it one clock later. At the top level the pending
    entry is locked from the arm onwards, so this only matters in the unit tests, which
    call the unit in every clock.
13. **FIR delay across a switch.** The front end loads the new FIR at ``fe_switch``. The
    low-pass (64, 128, 64) delays the stream by one sample more than the identity, so a
    frame-boundary switch between the two moves every bit after B by one sample, 0.65
    bit at DVD 1x. With the low-pass on CD2, the ratio-3 switch lost exactly that bit.
    No page asks the FIRs of two entries to share their delay, nor does the front end
    make up the difference. The formats give the low-pass to CD1 alone, and no switch
    test leaves CD1.
14. **A frame match that resolves after framing started.** In the word in which a
    *frame* match starts framing, a new match of the same word becomes P with the kind
    *frame*, because the kind follows the framing state before the word. The framer page
    starts framing only while searching, so when that P resolves it does nothing. The
    model drops it. It still counts as the previous match for the neighbour test of the
    next one.
15. **A frame match that resolves in a holding word.** The page starts framing in a
    tracking word only. A *frame* match made in TRACK that resolves in the first word of
    a HOLD is dropped, and framing waits for the next sync after the hold.
16. **Tagged word with two match streams.** In the tagged word of a switch between a row
    with the run detector and one without, the lanes below ``tag.lane`` and the lanes
    from it may take their matches from different sources. The model takes each lane's
    match from the source that its own ``acq_run_a`` selects.
17. **Sign of ``BRIGHT_LEVEL``.** The defect page gives it as a two's complement
    sample, while ``defect_cfg_t`` in ``sw_pkg.sv`` declares ``bright_level`` as plain
    logic. ``fields.py`` decodes it signed, as the page says. The two differ only for a
    level below 0, which no row uses and which the recommended range excludes. The
    package should follow the page.
18. **Freeze and the pre-guard.** ``freeze`` of a word is high when any of its own lanes
    is marked, by the defect or its post-guard. The pre-guard marks that a defect start
    ORs into earlier words do not raise ``freeze`` again, because those words have
    already been processed.
19. **Tag and later words in the defect and asymmetry units.** Both pages say the tagged
    word uses the pending entry for the whole word. As in the other units, the model
    also loads the working copy from it for the words after, unless ``load_active`` or
    ``switch_now`` comes in the same clock.
20. **Baseline of a zero shift.** The asymmetry page sets A to 0 in every clock whose
    working copy has both shifts zero. The model clears A from the clock after the copy
    changes, so a bit word two clocks after the load is the first to see a baseline of 0.
    The lane-3 bit and mid-point that the crossing term keeps for the next word are taken
    from every valid decision word, also a frozen one and one that arrives while both
    shifts are zero, because the page counts the transition into lane 0 whenever an
    earlier decision word has arrived. The crossing term's TRACK is the state that the
    model's timing loop shows on ``lock_state_o`` in the decision word's clock. That state
    follows the word two clocks behind, so the word that takes the loop into TRACK, and
    a word one clock after it, still step without the term.
21. **Decided words of the level adaptation.** The Viterbi page says that word k's own
    decided word is taken from the survivor memory in clock A_{k+15}, but the error sums of
    word k's samples need the decided words of indices I - 8 and I - 4 (words k - 2 and
    k - 1), and it forms them in that clock. The model forms the sums of word k at the
    arrival of word k + 15 with the decided words of k - 2 and k - 1, read out after the
    ACS of words k + 10 and k + 11, and updates at the arrival of word k + 16.
22. **Loads meeting a word or a tag.** Both pages let a load on ``load_active`` or
    ``switch_now`` override the update or the tag in the same clock. The models apply such
    a load before the next word, after the word of that clock, which leaves the same taps
    and levels because the load overwrites them and makes every earlier sample unusable.
23. **Defect fields of the rows.** ``formats.py`` programs ``BRIGHT_LEVEL`` 300,
    ``ATTACK_SHIFT`` 2, ``DECAY_SHIFT`` 8 and ``DROPOUT_LEVEL`` 80 in every row, and that
    bright level lies outside the safe range of `Register values per row`_. Only the
    defect streams set their own values. The rows keep the old ones until every top-level
    test has been run again with the recommended values of the defect page. This is a
    disagreement between the settings and the defect-recovery target.

Settled points
~~~~~~~~~~~~~~

Five earlier points are closed and no longer listed. The sync tolerances are the
recommended settings of ``formats.py`` (1 for BD and the archive format, 0 for CD and DVD,
see `Register values per row`_). ``top_cd_sync_alias_37``, ``top_cd_sync_alias_33`` and
``top_dvd_sync_alias_85`` cover a lone match one transition from legal data. ``top.Top`` now carries the defect detector and
drives ``hold_req_i`` from its freeze, so HOLD and the flywheel through it are reached at
the top level. The interface page now completes a switch whose bit B the front end has
passed when a soft reset comes (Mode switching), and ``top_switch_reset_after`` passes.
The Viterbi page now takes the equalizer's cursor into account, which
``test_viterbi_and_threshold_copies_share_the_index`` checks.

Lock-quality check in the model
-------------------------------

The model follows :doc:`units/lqc` and the confirmation, frame-error and verdict rules of
:doc:`units/framer`. ``sw_model/lqc.py`` holds ``QualityCheck``, stepped once per
framer-input word, that is the word on ``detect_o`` of the defect detector with its
erasure marks, one clock after the detector select. For each word it takes three inputs
of the same index: the word itself, the timing residual that the timing loop keeps per
decision word (``TimingLoop.residuals``) and the LMS error word of the equalizer
(``AdaptiveEqualizer.errors``). The page pairs these by word order with equal indices, so
looking them up by index gives the same pairs. A missing residual never happens on the
streams we run. If it did, the word would count in ``Top.trace.missing_residuals`` and
read as FREQ_ACQ, which erases.

Verdicts and re-init requests leave four clocks after the check takes their word, and
they travel through the same event heap as the framer's events, so a soft reset drops them
like any other word in flight. The framer's back keeps the verdict queue and the
confirmation copy, and erases every bit that no verdict covers. The asymmetry unit, the
equalizer and the Viterbi detector each keep one pending request (a newer one ORs its
flags and takes its index) and apply it before the first word whose lane-0 index i has
sd(i, index) >= 0. The equalizer runs in every case, because the check reads its errors.

An ``expect.txt`` line holds ``tdata`` (8 hex digits), ``tuser`` (11 hex digits, the 43
bits of ``axis_user_t`` with ``frame_error`` between ``count`` and ``discontinuity``) and
``tlast``. The testbench compares the whole of ``tuser`` on every beat and names the first
field that differs.

The re-init rules of the equalizer, the Viterbi detector and the asymmetry unit, their
error words and the envelope mid-point follow their own pages. Where a page is silent or
two pages differ we chose as follows.

.. list-table::
   :header-rows: 1

   * - Item
     - Model
   * - residual of a word
     - lock state with which the loop processed it, sum of its transition errors
       saturated to 15 bits, its counted transitions, its short and long raw runs; zeros
       for held, blank and ignored words, and FREQ_ACQ for the word ignored at a command
       switch
   * - used lanes
     - lane i of a word counts when bit i of the LMS error word's ``used`` is set and bit
       i of the framer-input word's ``erase`` is clear, whatever the detector select, so
       lanes inside defects and their guards and every lane the threshold path erases
       outside TRACK contribute nothing
   * - mean-square test
     - fails when S2 > 64 * ``msq_limit`` * N, with the product at full width
   * - outstanding re-init
     - cleared by the first window that closes with sd(F, X) >= 0, judged or skipped

Silent-failure judgement
~~~~~~~~~~~~~~~~~~~~~~~~

``measure.py`` treats every bit of a packet whose last word carries ``frame_error`` as
erased, because the ECC discards such a frame. Those erasures count as expected, like the
fill of a slipped frame, so they do not move ``first_unflagged_bits``. A stream then fails silently
when any of the figures below is above zero. Isolated errors at the operating point are
left to the accuracy target, which is why a window needs four errors.

.. list-table::
   :header-rows: 1

   * - Figure
     - Definition
   * - ``misframed_unflagged``
     - frames whose first bit is not a transmitted frame start and which leave at least one
       bit unerased
   * - ``silent_windows``
     - disjoint stretches of 256 output bits, each starting at an unerased error, that
       hold at least 4 unerased errors
   * - ``silent_failures``
     - ``slips`` + ``misframed_unflagged`` + ``silent_windows``

The asymmetry streams and the tests below carry the targets ``silent_failures`` = 0 and
``misframed_unflagged`` = 0 besides their own.

.. list-table::
   :header-rows: 1

   * - Test
     - Stream
   * - ``top_false_match_BD4``, ``top_false_match_ARC``
     - an exact copy of the sync placed in the data 400 bits after the channel bit that is
       sampled when the timing loop enters TRACK (found by a first model run), with the
       real syncs from 400 bits before that bit up to the copy broken, so that the copy is
       the first match in TRACK; ``gen_case.py`` stops when the framer does not frame on it
   * - ``top_dropout_sync_CD24``, ``top_dropout_sync_DVD8``, ``top_dropout_sync_BD4``,
       ``top_dropout_sync_ARC``
     - a 500-bit dropout centred on a sync in the middle of the stream, one per format
       (588, 1,488 and 1,932-bit frames), with the defect-recovery targets

Lock-quality results
~~~~~~~~~~~~~~~~~~~~

The check judges the equalizer's LMS error whatever detector is selected, because the
Viterbi branch error follows an offset or a bad set of taps through its adaptive levels
while the LMS error against the fixed target shows both. A lane counts only where the
error word uses it and the framer-input word does not erase it, so a window inside a
dropout has N = 0 and is skipped. The mean square fails when S2 > 64 * ``msq_limit`` * N.
Every row of ``formats.py`` uses the values below, which lie inside the clamps
(``LQC_MEAN_LIMIT_MAX`` = 31, ``LQC_MSQ_LIMIT_MAX`` = 255, ``LQC_PHASE_LIMIT_MAX`` = 64)
and the joint rule.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``window_shift``
     - 5 (W = 32 words)
   * - ``settle_windows``
     - 2
   * - ``viol_limit``
     - 8
   * - ``mean_limit``
     - 16
   * - ``msq_limit``
     - 200
   * - ``phase_limit``
     - 48

The figures below come from the model half of each ``make test-NAME`` (``gen_case.py``,
then ``measure.py`` or ``check_case.py``) with these values. No RTL run is in them. Of
the 76 top-level tests that measure targets, 52 meet every target on the model and 24 do
not. No stream leaves a slip, a misframed frame or a window of errors unflagged, with one
exception in measurement only (``top_vit_switch_target`` below).

.. list-table:: Lock, defect and framing streams that meet their targets
   :header-rows: 1

   * - Test
     - Lock time
     - First unflagged bit
     - Resume after the defect
   * - ``top_lock_CD8_ci``
     - 984
     - 1,847
     -
   * - ``top_lock_slow_DVD8_ci``
     - 909
     - 3,154
     -
   * - ``top_lock_slow_BD1_ci``
     - 867
     - 4,082
     -
   * - ``top_lock_ARC_ci``
     - 2,483
     - 6,014
     -
   * - ``top_vit_lock_ARC``
     - 2,398
     - 5,998
     -
   * - ``top_sync_run_CD8``
     - 619
     - 1,847
     -
   * - ``top_dropout_sync_CD24``, ``_DVD8``, ``_BD4``, ``_ARC``
     - 448, 521, 603, 1,184
     - 1,453, 2,911, 3,965, 4,741
     - 101, 73, 88, 93
   * - ``top_dropout_BD2``, ``top_dropout_DVD8``, ``top_bright_BD4``
     - 452, 512, 955
     - 3,796, 2,619, 4,474
     - 124, 124, 123
   * - ``top_defect_sync_DVD8``, ``top_defect_back_DVD8``
     - 636, 649
     - 2,922, 2,906
     - 70, 97 (the second of two dropouts)
   * - ``top_false_match_BD4``, ``top_false_match_ARC``
     - 8,599, 8,523
     - 10,931, 11,084
     -

The first unflagged bit follows the lock by one to three frames, because framing
confirmation waits for a sync found at its flywheel position after the first sync in
TRACK, and two settle windows of 128 bits follow.

.. list-table:: Streams that miss a target on the model
   :header-rows: 1

   * - Test
     - Missed target
     - Cause
   * - ``top_lock_short_BD2_30``, ``_BD4_35``, ``_ARC_33``
     - lock time 15,996, 4,566 and 5,703 against 4,000
     - the timing loop locks late, the check issues no re-init
   * - ``top_asym_*`` at ``BASELINE_SHIFT`` 2 (six tests), ``top_asym_*_shift8`` (seven of
       nine), ``top_asym_dc_step_limit_BD4_cross``, ``top_asym_neg_limit_ARC_cross``,
       ``top_asym_neg_bypass_DVD8_cross``, ``top_asym_dc_step_bypass_ARC_cross``
     - lock time, baseline distance (5 to 118 units against 4) or both
     - mean failures re-initialize the baseline from the envelope mid-point, which lands it
       far from its level, so the mean fails again and lock is lost
   * - ``top_switch_reset_after``
     - first unflagged bit 18,701 against the test's 18,098
     - five mean failures in a row after the relock
   * - ``top_defect_acquire_BD2``
     - no resume in 12,000 bits
     - the loop stays in FREQ_ACQ after a dropout during acquisition
   * - ``top_vit_switch_target``
     - 294 unflagged errors as measured
     - the window across the target switch fails mean and mean square, the re-inits break
       lock and the output resumes 88 bits short after 13,500 erased bits, which is more
       than ``measure.py`` follows (48 bits), so it counts correct bits as errors
   * - ``top_vit_switch_round_trip``
     - second switch never starts
     - frame lock is lost after the first target switch

The frame-boundary switches without the Viterbi detector (``top_switch_ratio``,
``top_switch_round_trip``, ``top_switch_late_arm``, ``top_cd_sync_alias_37``) meet their
targets with no lost or duplicated bit, but the check fails every window after the switch
until the timing loop loses lock, and 52 % to 62 % of their output is erased. In
``top_switch_ratio`` (CD2 to DVD1) the LMS error after the switch has an RMS of about 139
against the 113 that ``msq_limit`` 200 allows, and the taps re-initialized to ``tap_init``
do not bring it down before the next judged window. The
``*_long`` asymmetry streams (200,000 and 400,000 bits) and the one-million-bit lock rows of
``make targets`` were not run with these rules.

Lock-quality calibration
~~~~~~~~~~~~~~~~~~~~~~~~

We calibrated the check on the model with ``dv/model/lqc_calib.py``, which runs the streams
of the top-level tests (20,000 bits each) and records, for every window, the sums of both
detectors' errors, the phase sums and the violations. It changes the rules only in a
subclass of ``QualityCheck`` and, for the restart values, a patched copy of the asymmetry
unit's ``push``, so the project model stays the baseline. A window is classed by its own
decisions: we clear every erasure, align the output with ``measure.py`` and take the error
rate of the bits from 256 bits before the window to its end.

.. list-table::
   :header-rows: 1

   * - Class
     - Windows
   * - healthy
     - decisions under 1 % wrong, TRACK or HOLD, more than 600 bits from a defect
   * - healthy, no crossing term
     - as healthy, in the asymmetry and DC-step tests that run the baseline at shift 2
       with ``cross_shift`` 0 (``asym_pos_limit``, ``asym_neg_limit``,
       ``asym_dc_step_bypass``)
   * - grey
     - decisions 1 % wrong or more, mostly BD4 at 14 dB SNR with a 0.2 % offset
   * - offset
     - after a DC step of 20 or 40 units with the baseline loop off (both shifts 0)
   * - broken
     - ``adapt_limits`` on BD4 and ARC, taps loaded at saturation (``MU_SHIFT`` is clamped
       to 7 and ``tap_init`` holds the extreme taps), no output bit lines up with the data

The windows were recorded at W = 8 with re-inits off and summed into 16 and 32 words, so
one run gives every W. Note that the BD4 stream at 14 dB is not broken with re-inits off.
About half of its windows are under 1 % wrong and the rest between 1 % and 10 %. Under the
current rules and values about 40 % of its decisions are wrong, and that comes from the
re-init cycle, not from the noise.

Residuals per lane at W = 32 words
''''''''''''''''''''''''''''''''''

Command: ``lqc_calib.py --policy none --set lqc__window_shift=3 --json stats.json``, then
``lqc_calib.py report stats.json``. Healthy classes give the 50th, 99th and 99.9th
percentile and the maximum, the others the minimum, 1st percentile and median. "LMS" is the
equalizer's error, "branch" the Viterbi detector's.

.. list-table::
   :header-rows: 1

   * - Class
     - Windows
     - abs(S1)/N, LMS
     - abs(S1)/N, branch
     - S2/N, LMS
     - S2/N, branch
     - abs(P)/Np
     - V
   * - healthy
     - 3165
     - 1.3, 9.4, 16.9, 52.3
     - 1.2, 7.3, 11.6, 53.8
     - 1320, 4474, 6136, 13124
     - 826, 2945, 4412, 17004
     - 1.0, 11.9, 22.4, 29.5
     - 0, 0, 1, 4
   * - healthy, no crossing term
     - 378
     - 12.8, 53.8, 64.2, 67.2
     - 8.2, 34.1, 36.3, 36.4
     - 2952, 5252, 5631, 5642
     - 1668, 3688, 4219, 4401
     - 0.7, 10.9, 18.7, 18.9
     - 0, 0, 0.6, 1
   * - grey
     - 128
     - 0.1, 0.2, 4.3
     - 0.0, 0.0, 2.7
     - 1319, 1935, 4170
     - 625, 1424, 2436
     - 0.0, 0.1, 5.4
     - 0, 0, 0
   * - offset
     - 79
     - 16.3, 19.2, 28.4
     - 0.8, 1.5, 11.6
     - 971, 1230, 1895
     - 534, 550, 855
     - 0.0, 0.0, 0.6
     - 0, 0, 0
   * - broken
     - 181
     - 0.0, 1.4, 76.6
     - 0.1, 0.2, 8.3
     - 33772, 35891, 41311
     - 3287, 3697, 8397
     - 0.0, 0.1, 2.3
     - 0, 0, 0

At W = 16 the healthy maxima are 57.7 (mean, LMS) and 23,843 (mean square, LMS, one window
across the frame-boundary switch of ``switch_frame``), and the broken minimum of the LMS
mean square is 30,014. At W = 8 the offset class reaches down to 0.5 because its first
windows still hold samples from before the step.

Three things follow. The Viterbi branch error does not see either failure, because the
adaptive levels follow both the offset and the saturated taps (broken minimum 3,287 against
a healthy maximum of 17,004). The LMS error separates them by a factor of 2.5 in the mean
square. Both the phase and the violation tests stay quiet on every class, so they catch
none of these failures and are left to timing faults. The mean-square limit needs about
12,800 per lane, which 16 * ``msq_limit`` with ``msq_limit`` at most 64 cannot reach.

Proposed values
'''''''''''''''

.. list-table::
   :header-rows: 1

   * - Field or rule
     - Now
     - Proposed
   * - source of S1 and S2
     - selected detector
     - LMS error of ``sw_adeq`` whatever the detector, N counted on its used lanes
   * - ``window_shift``
     - 4 (W = 16)
     - 5 (W = 32)
   * - ``settle_windows``
     - 2
     - 2
   * - ``mean_limit``, clamp maximum
     - 8, 10
     - 16, 31
   * - mean-square test, ``msq_limit``, clamp maximum
     - S2 > 16 * ``msq_limit`` * N, 64, 64
     - S2 > 64 * ``msq_limit`` * N, 200, 255
   * - ``phase_limit``
     - 64
     - 48
   * - ``viol_limit``
     - 8
     - 8

The product 64 * 255 * 128 needs 21 bits. With these values, on the windows above (from
``lqc_calib.py report``, counted offline):

.. list-table::
   :header-rows: 1

   * - Class
     - W = 16, failing
     - W = 32, failing
     - Test that fails
   * - healthy
     - 0.17 %
     - 0.16 %
     - mean, a few mean square at the switch and after the DC step
   * - healthy, no crossing term
     - 41 %
     - 42 %
     - mean
   * - grey
     - 9.2 %
     - 3.1 %
     - mean
   * - offset
     - 97.5 %
     - 100 %
     - mean
   * - broken
     - 100 %
     - 100 %
     - mean square

At W = 16 the same limits miss 2.5 % of the offset windows, which is why we propose W = 32.
The tests with the baseline at shift 2 and no crossing term leave a true mean error of 13
to 67 units, so they fail the mean test at any limit the clamp allows. Their bits are right,
so this costs output, not safety, but those tests will not meet their lock figure unless
they move to the crossing term.

Re-init responses
'''''''''''''''''

Command: ``lqc_calib.py --proposed --set lqc__window_shift=5 --policy POLICY --json
FILE``, then ``lqc_calib.py policies FILE``. Every run uses the proposed values above,
except the first row, which is the project model with ``formats.py`` as it stands. Loss of
lock re-initializes every loop in every row, and a changed restart value applies to those
re-inits too. There are 24 healthy and 7 damaged streams (the DC step at
``cross_shift`` 0, two BD4 streams at 14 dB, the two ``adapt_limits``
streams and the two open-loop DC steps).

.. list-table::
   :header-rows: 1

   * - Response
     - Healthy erased, after lock
     - Healthy silent failures (streams)
     - Healthy lock within 4,000 bits
     - Damaged erased
     - Damaged silent failures (streams)
     - Re-inits, healthy and damaged
     - Resume after dropout (DVD8, BD4 bright)
   * - current rules and values
     - 100 %, 100 %
     - 0
     - 0
     - 100 %
     - 0
     - 391, 230
     - none, none
   * - (a) page rules
     - 37.3 %, 8.6 %
     - 0
     - 10
     - 84.8 %
     - 10 (1)
     - 40, 80
     - none, 507
   * - (b) holdoff until a judged window passes
     - 36.0 %, 16.7 %
     - 0
     - 10
     - 79.6 %
     - 22 (1)
     - 21, 17
     - none, none
   * - (c) baseline restarts from its own value
     - 37.8 %, 21.0 %
     - 0
     - 10
     - 73.5 %
     - 32 (2)
     - 198, 212
     - none, 251
   * - (c) baseline restarts from zero
     - 34.0 %, 12.7 %
     - 0
     - 10
     - 72.7 %
     - 32 (2)
     - 121, 195
     - none, 251
   * - (c) baseline restarts from the 16-word mean mid-point
     - 35.4 %, 4.4 %
     - 0
     - 10
     - 84.8 %
     - 10 (1)
     - 41, 84
     - none, 507
   * - (d) erase only
     - 31.5 %, 4.6 %
     - 1 (1)
     - 11
     - 73.0 %
     - 33 (3)
     - 3, 5
     - 252, 251
   * - (b) holdoff with the 16-word mean restart
     - 30.8 %, 4.2 %
     - 1 (1)
     - 10
     - 74.3 %
     - 32 (2)
     - 21, 16
     - 1,020, 1,403
   * - mean failures only, 16-word mean restart
     - 32.8 %, 8.6 %
     - 1 (1)
     - 11
     - 72.5 %
     - 32 (3)
     - 52, 167
     - 380, 891

Apart from the DC step below, every silent failure of the damaged streams is in the two BD4
streams at 14 dB, which are noise-limited rather than broken. Their grey windows overlap
the healthy ones in both the mean and the mean square, so no limit that keeps ARC quiet
erases them. Erase only, the holdoff with the 16-word restart and the mean-only response
also leave one silent failure (21 to 28 unflagged errors) at the 40-unit DC step on ARC, in
the healthy stream with the crossing term and, for erase only and the mean-only response,
also without it. The restarts from the 16-word mean and from the envelope mid-point give
the same damaged figures, and the 16-word mean halves the erasures after lock on the
healthy streams.

We ran the four leading responses again with every seed raised by 100
(``--seed-offset 100``).

.. list-table::
   :header-rows: 1

   * - Response
     - Healthy erased, after lock
     - Healthy silent failures (streams)
     - Damaged silent failures (streams)
     - Resume after dropout (DVD8, BD4 bright)
   * - (a) page rules
     - 30.2 %, 16.9 %
     - 1 (1)
     - 6 (1)
     - none, 508
   * - (c) 16-word mean restart
     - 26.1 %, 8.3 %
     - 1 (1)
     - 6 (1)
     - none, 764
   * - (d) erase only
     - 26.2 %, 12.9 %
     - 1 (1)
     - 6 (1)
     - 246, 252
   * - (b) holdoff with the 16-word mean restart
     - 27.2 %, 8.6 %
     - 2 (2)
     - 6 (1)
     - 374, 636

The healthy silent failure common to all four is one slip with no bit in error in
``switch_command`` on BD4 (seed 117), which the check does not change. The holdoff adds one
of 69 errors after the bright defect on BD4 (seed 154). The damaged ones are again the BD4
stream at 14 dB. The DVD8 dropout again never resumes when a window re-initializes the taps.

We recommend the proposed values with the page rules and one change to the baseline
restart:

    A baseline re-init loads the accumulator with M = S >> 4 (arithmetic shift), where S
    is the sum of ``envelope_mid_i`` over the 16 words that the asymmetry unit accepted up
    to and including the restart word, and then runs at ``BASELINE_ACQ_SHIFT`` for
    ``BASELINE_ACQ_WORDS`` words as before.

The model was run only where 16 words had passed since the last reset, which holds for
every re-init on these streams.

Two cases remain open with the recommended response. In ``top_dropout_DVD8`` the windows
inside the 500-bit dropout keep 96 to 128 of 128 lanes used, so they are judged with an LMS
mean square of 45,000 to 52,000. The mean-square failure re-initializes the taps in the
middle of the dropout, the following mean failures restart the baseline, and the timing
loop leaves TRACK about 1,500 bits after the first failure and does not relock before the
stream ends, so the output never resumes. With erase only the same stream resumes 252 bits
after the dropout. The fix belongs to the ``used`` flags of the error words inside defects.
The BD4 stream at 14 dB leaves 10 silent windows (58 unflagged errors) with the page rules,
the 16-word restart and erase only, and its second seed 22 (146 errors) with erase only and
the holdoff, so noise that leaves the detector 1 % to 10 % wrong is not caught by any limit
we measured.

Lock time
'''''''''

``first_unflagged_bits`` of ``measure.py`` is the bit after the last unexpected erasure, so the check's
own erasures move it. We also took the lock as the later of two bits: the end of the last
window with a word outside TRACK and HOLD, and the end of the last window whose decisions
(erasures cleared) are 5 % wrong or more. Both come from the window records, so they are
good to about one window (128 bits) plus the 256 bits over which a window's errors are
counted. The runs use the proposed values and the 16-word restart (``lqc_calib.py
--proposed --set lqc__window_shift=5 --policy slow --streams ...``, then ``lqc_calib.py lock
FILE``). None of them issued a re-init from a window.

.. list-table::
   :header-rows: 1

   * - Test
     - Bits
     - Stays in TRACK from
     - Aligned from
     - Lock
     - First unflagged bit
     - ``first_unflagged_bits``
   * - ``top_lock_CD8_ci``
     - 60,000
     - 1,109
     - 598
     - 1,109
     - 1,494
     - 1,847
   * - ``top_lock_slow_DVD8_ci``
     - 60,000
     - 1,134
     - 749
     - 1,134
     - 1,516
     - 3,154
   * - ``top_lock_slow_BD1_ci``
     - 60,000
     - 980
     - 595
     - 980
     - 1,365
     - 4,082
   * - ``top_lock_ARC_ci``
     - 60,000
     - 2,703
     - 1,550
     - 2,703
     - 3,086
     - 6,014
   * - ``top_lock_short_BD2_30``
     - 20,000
     - 16,101
     - 16,101
     - 16,101
     - 16,487
     - 19,538
   * - ``top_lock_short_BD4_35``
     - 20,000
     - 4,713
     - 4,585
     - 4,713
     - 5,101
     - 7,941
   * - ``top_lock_short_ARC_33``
     - 20,000
     - 5,890
     - 4,482
     - 5,890
     - 6,274
     - 9,428

With this definition the four CI lock tests meet 4,000 bits and the three short lock tests
do not. Their late lock is the timing loop's, because the check issued no re-init in them.
The first unflagged bit follows the lock by about 380 bits, that is the window that holds
the lock bit and the two settle windows.

Not measured
''''''''''''

The lock rows of the target runs (ten rows, ``lock`` and ``lock_slow``, one million bits)
were not run with the new definition. A baseline that relocks 20 units off was not
produced directly, and the open-loop DC steps stand in for it. No RTL was run.
