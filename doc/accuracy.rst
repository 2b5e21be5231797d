Detector accuracy
=================

The accuracy target asks that the bit-true model's Viterbi detector reach a bit error rate
of 1e-4 within 0.5 dB of a floating-point MLSE on the PR(a,b,b,a) channel. We measure it
with ``dv/model/accuracy.py``, which runs two chains on the same channel streams and
counts NRZ bit errors against the transmitted bits.

The bit-true chain is the full top model (``top.Top``) with the Viterbi detector selected
and the row's own mode table (``formats.values``), so every unit runs as in the top-level
tests. ``accuracy.Recorder`` keeps the Viterbi words and the threshold copies that meet at
the detector select, and each detector's bits are counted from there. The floating-point
chain is ``sw_model.mlse`` (:doc:`model`, Floating-point MLSE). It samples at the true bit
instants, fits an 11-tap equalizer to the target by least squares on the true bits and
runs a floating-point Viterbi detector with squared-error metrics and the ideal levels of
a and b.

The accuracy curves, the asymmetry sweeps and the closed-loop runs at the operating point
on this page come from a model without the lock-quality check. The lock sweep over seeds,
the silent-failure sweep and the long DC-step streams come from a model with the check
but without the current dropout levels (144 on the archive row, 168 elsewhere), the
separate violation counts of marks and spaces and the verdict queue of the timing loop.
None of these runs has been repeated on the current design.

Open and closed loop
--------------------

The curve and the sweeps run with the timing loop open. ``Recorder`` drops every NCO
control word, so the NCO steps at the programmed period. The stream has no frequency
offset and a channel phase that puts the instants on the bit edges (DVD8, phase 0.62) or
bit centres (BD4, 0.31, and ARC, 0.41), the centre of the range where the threshold
detector's error rate is lowest with the recommended FIRs, which delay the stream by one
sample. The target compares detectors, and the MLSE is given the true instants too, so
both chains see the same ideal timing. With the loop closed the timing loop does not lock
at the SNR at which the target is decided (`Operating points`_). The lock state machine
still runs with the loop open, and its events have no effect on the bits counted, because
erasures are not used here. Its no-progress verdicts are dropped, though. The open loop
never reaches TRACK, and each restart would re-initialize the baseline and the Viterbi
levels every few thousand bits (13 times in the 100,000-bit DVD8 stream of the CI test).

The first 20,000 bits, where the equalizer and the levels settle, and the last 600 bits
are not counted. Each detector's output is lined up with the truth by the best match over
a window, and the run reports the difference of the two offsets, which must be zero for
the detector select. Error rates are given with their error count, and ``accuracy.py``
also prints the 95 % Clopper-Pearson interval of each.

Accuracy on PR(a,b,b,a)
-----------------------

DVD8 (PR(a,b,b,a), a = 60, b = 150, d = 2), loop open, streams of 200,000 bits from seed
11 upwards. A point adds streams until both detectors have 100 errors or 2,000,000 bits
(1,793,950 counted) are reached. ``make accuracy-curve`` runs the same command and fails
when the gap at 1e-4 exceeds 0.5 dB or the curves do not cross 1e-4:

.. code-block:: sh

   PYTHONPATH=dv/model python3 dv/model/accuracy.py curve --row DVD8 \
       --snr 9.5 10 10.5 11 11.5 --bits 200000 --max-bits 2000000

.. table:: Bit error rate against SNR on DVD8, loop open (errors)

   ========  ============  ================  =============  ===========================
   SNR (dB)  Bits counted  Bit-true Viterbi  Float MLSE     Bit-true threshold detector
   ========  ============  ================  =============  ===========================
   9.5       358,790       7.83e-4 (281)     5.21e-4 (187)  5.58e-2
   10.0      358,790       4.32e-4 (155)     3.04e-4 (109)  4.54e-2
   10.5      717,580       1.94e-4 (139)     1.80e-4 (129)  3.62e-2
   11.0      1,255,765     9.48e-5 (119)     1.03e-4 (129)  2.83e-2
   11.5      1,793,950     4.35e-5 (78)      5.18e-5 (93)   2.19e-2
   ========  ============  ================  =============  ===========================

Interpolating log10 of the rate linearly in SNR, the model crosses 1e-4 at 10.96 dB and
the MLSE at 11.02 dB, so the model is 0.06 dB ahead and the target is met. Taking the
upper 95 % limit of the model's rate against the lower limit of the MLSE's, the model is
0.22 dB behind, still inside 0.5 dB. The crossing lies between the 10.5 dB and 11.0 dB
points, which both rest on counts of 100 or more. At 11.5 dB both detectors stop at
2,000,000 bits with fewer than 100 errors. Note that the float MLSE is not a strict bound.
It uses fixed ideal levels, while the model adapts its levels to what its power-of-two
equalizer delivers, and from 11 dB up the model is slightly ahead.

Asymmetry sweeps
----------------

The channel generator changes the mark length by the asymmetry, half on each edge, in
steps of 1/8 bit (one point of its grid on each side), so the sweep uses multiples of
0.125 bit. Each point is one stream of 200,000 bits at 11 dB with seed 11, loop open, run
with the level adaptation on (``THRESHOLD`` 32) and with ``ADAPT_CTRL.LEVEL_FREEZE`` set,
which keeps the initial levels. The threshold column is the bit-true threshold detector on
the same stream and the MLSE column the float MLSE with its fixed ideal levels. 179,395
bits are counted per point. ``make accuracy-sweep-DVD8`` and ``make
accuracy-sweep-BD4`` run the two sweeps.

.. code-block:: sh

   PYTHONPATH=dv/model python3 dv/model/accuracy.py sweep --row DVD8 --snr 11 --bits 200000
   PYTHONPATH=dv/model python3 dv/model/accuracy.py sweep --row BD4 --snr 11 --bits 200000

.. table:: PR(a,b,b,a), DVD8 at 11 dB, loop open, error rate (errors)

   ================  =================  =================  ==================  =============
   Asymmetry (bits)  Viterbi, levels    Viterbi, levels    Threshold detector  Float MLSE
                     adapt              frozen
   ================  =================  =================  ==================  =============
   -0.375            2.40e-4 (43)       3.46e-3 (621)      3.82e-2             3.52e-3 (632)
   -0.25             1.39e-4 (25)       1.10e-3 (198)      3.23e-2             1.03e-3 (184)
   -0.125            1.00e-4 (18)       3.40e-4 (61)       2.88e-2             2.12e-4 (38)
   0                 8.36e-5 (15)       1.45e-4 (26)       2.78e-2             8.36e-5 (15)
   +0.125            1.00e-4 (18)       3.62e-4 (65)       2.95e-2             2.06e-4 (37)
   +0.25             1.00e-4 (18)       1.45e-3 (261)      3.34e-2             1.00e-3 (180)
   +0.375            1.62e-4 (29)       4.26e-3 (765)      3.93e-2             3.76e-3 (675)
   ================  =================  =================  ==================  =============

.. table:: PR(a,b,a), BD4 at 11 dB, loop open, error rate (errors)

   ================  =================  =================  ==================  =============
   Asymmetry (bits)  Viterbi, levels    Viterbi, levels    Threshold detector  Float MLSE
                     adapt              frozen
   ================  =================  =================  ==================  =============
   -0.375            1.78e-4 (32)       2.99e-3 (537)      2.94e-2             2.47e-3 (443)
   -0.25             8.36e-5 (15)       9.09e-4 (163)      2.41e-2             5.18e-4 (93)
   -0.125            3.90e-5 (7)        2.17e-4 (39)       2.13e-2             6.69e-5 (12)
   0                 2.79e-5 (5)        1.06e-4 (19)       2.05e-2             2.23e-5 (4)
   +0.125            4.46e-5 (8)        2.45e-4 (44)       2.15e-2             8.92e-5 (16)
   +0.25             6.13e-5 (11)       9.20e-4 (165)      2.48e-2             5.46e-4 (98)
   +0.375            1.39e-4 (25)       2.88e-3 (516)      2.99e-2             2.36e-3 (423)
   ================  =================  =================  ==================  =============

Up to 3/8 bit of asymmetry the adaptive levels keep the error rate within a factor of
three (DVD8) to six (BD4) of the symmetric channel, while the float MLSE with its fixed
levels loses a factor of about 45 (DVD8) to 110 (BD4), and the Viterbi detector with
frozen levels degrades much like it. The threshold detector stays more than two orders of
magnitude behind the Viterbi detector everywhere. Points with fewer than 100 errors carry
the wide intervals that their counts imply (for example 5 errors in 179,395 bits is
9.1e-6 to 6.5e-5).

Operating points
----------------

The operating point of a target is the SNR at which the bit-true Viterbi detector reaches
a BER of 1e-4 with ideal timing, measured like the curve above with the loop open. DVD8
stands for PR(a,b,b,a), and BD4 and ARC for PR(a,b,a). ``make accuracy-curve``,
``make accuracy-curve-BD4`` and ``make accuracy-curve-ARC`` measure them. A point adds
streams of 200,000 bits until both detectors have 100 errors or its bit limit is
reached.

.. table:: SNR at a BER of 1e-4, loop open

   ====  ===========  ========  ==========  ====================================
   Row   Target       Model     Float MLSE  Points next to the crossing (errors)
   ====  ===========  ========  ==========  ====================================
   DVD8  PR(a,b,b,a)  10.96 dB  11.02 dB    10.5 dB (139), 11.0 dB (119)
   BD4   PR(a,b,a)    10.41 dB  10.12 dB    10.0 dB (165), 10.5 dB (156)
   ARC   PR(a,b,a)    11.76 dB  11.80 dB    11.5 dB (133), 12.0 dB (100)
   ====  ===========  ========  ==========  ====================================

The error counts are the model's, and the MLSE has at least 100 errors at each of these
points too. On PR(a,b,a) the model is 0.29 dB behind the MLSE on BD4 and 0.04 dB ahead
on ARC. The accuracy target itself applies to PR(a,b,b,a) only.

Closed loop at the operating point
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Near these SNRs (11, 10.3 and 11.7 dB) we ran the ``lock`` stream with the Viterbi
detector selected, from +2 % with 0.5 % modulation over 50,000 bits, 60,000 bits per
stream. The loop locks on none of the three rows, so no closed-loop BER can be given
beside the ideal one.

.. code-block:: sh

   PYTHONPATH=dv/model python3 dv/model/lock_seeds.py --rows DVD8 --signs + \
       --seeds 30 31 32 --bits 60000 --snr 11 --viterbi

.. table:: Closed loop from +2 %, Viterbi detector selected, 60,000 bits

   ====  =======  ====  =============  =================================================
   Row   SNR      Seed  TRACK entries  Outcome
   ====  =======  ====  =============  =================================================
   DVD8  11 dB    30    0              erased to the end
   DVD8  11 dB    31    1              lost again, 258 bits sent, erased to the end
   DVD8  11 dB    32    0              erased to the end
   BD4   10.3 dB  30    0              FREQ_ACQ to the end
   ARC   11.7 dB  30    3              lost 3 times, 223 of 1,020 unflagged bits wrong
   DVD8  14 dB    30    8              lost 8 times, 31 of 38,648 unflagged bits wrong
   DVD8  16 dB    30    1              lock at 1,139 bits, no error in 58,214 bits
   ====  =======  ====  =============  =================================================

The ARC stream at its operating point and the DVD8 stream at 14 dB are silent failures.
The loop reaches TRACK while its decisions slip, and the output leaves unflagged until the
loss-of-lock monitors react. At 16 dB DVD8 locks and holds TRACK.

To see why, we ran the timing loop's monitors on the same chain with the loop open and
ideal timing, where any lock failure comes from noise alone. Each figure is over 60,000
bits (seed 11, 203 windows of 64 words). The lock test of PHASE_ACQ fails a window when
more than half of its phase errors exceed ``PHASE_LOCK_LEVEL``, and TRACK counts a window
as lost when more than half exceed ``LOSS_PHASE_LEVEL``.

.. table:: Timing-loop monitors with ideal timing

   ====  =======  ===========  ============  =============  ==========  ============
   Row   SNR      Phase error  Lock windows  TRACK windows  Violations  Slip balance
                  (rms)        failed        lost           per window  beyond 2
   ====  =======  ===========  ============  =============  ==========  ============
   DVD8  11 dB    82.7         99.5 %        77.3 %         0.7 (12)    18.2 %
   DVD8  14 dB    49.5         73.4 %        5.4 %          0.1 (12)    14.8 %
   DVD8  26 dB    14.3         0             0              0 (12)      0
   BD4   10.3 dB  48.4         13.8 %        0              6.1 (16)    6.9 %
   ARC   11.7 dB  44.4         68.5 %        3.0 %          6.6 (16)    14.8 %
   ====  =======  ===========  ============  =============  ==========  ============

The violation limit (in parentheses) is not the problem. On DVD8 the phase-detector noise
alone (median 45, rms 83 at 11 dB) lies above the levels of 28 and 40, so the loop can
pass neither the lock test nor a TRACK window, and at 14 dB one window in 20 still counts
as a loss. Raising the levels does not help. At ``PHASE_LOCK_LEVEL`` 64 and
``LOSS_PHASE_LEVEL`` 72, where noise fails fewer than 1 % of windows, the same three DVD8
streams at 11 dB enter TRACK 4 to 9 times and send 13,621 to 56,436 unflagged wrong bits,
because the loop is not locked at all. Even at zero offset (seed 30, 40,000 bits at 11 dB)
the loop's decisions do not stay aligned with the transmitted bits before the last window,
with the recommended gains and with every gain shift lowered by 2 (``KP_ACQ`` 10,
``KI_ACQ`` 3, ``KP_TRACK`` 9, ``KI_TRACK`` 1), where their alignment changes 28 times. The
limit is the phase detector itself, which works on threshold decisions with 2.8 % NRZ
errors at 11 dB.

On BD4 the monitors mostly pass with ideal timing, but from +2 % the loop stays in
FREQ_ACQ for the whole stream. Stage 1 of the frequency detector counts short runs as
evidence of a slow clock, and at 10.3 dB noise alone makes them (6.1 raw violations per
window with ideal timing). On the lock stream of seed 30 at 10.3 dB, FREQ_ACQ sees 404
short runs against 9 long ones in 5,165 words, and the integrator runs to its limit of
1,048,575 within 500 clocks and stays near it, where 2 % needs about 335,000. The
frequency detector needs evidence that noise does not bias, or a noise floor under which
it does not step.

Top level with the Viterbi detector
-----------------------------------

The lock streams of the archive row ran for one million bits with each detector selected,
on the seed of ``make targets`` and with the loop closed as in every top-level test:

.. code-block:: sh

   PYTHONPATH=dv/model python3 dv/model/accuracy.py lock --row ARC --scenario lock \
       --seed 30 --bits 1000000
   PYTHONPATH=dv/model python3 dv/model/accuracy.py lock --row ARC --scenario lock_slow \
       --seed 30 --bits 1000000

.. table:: ARC lock streams on the full top model, 1,000,000 bits, seed 30, 26 dB

   ======================  =========  ============  =====  =====================
   Stream                  Detector   Bits to lock  Slips  Unflagged bit errors
   ======================  =========  ============  =====  =====================
   +2 % (``lock``)         threshold  941           0      2
   +2 % (``lock``)         Viterbi    941           0      0
   -2 % (``lock_slow``)    threshold  2,124         0      0
   -2 % (``lock_slow``)    Viterbi    2,124         0      0
   ======================  =========  ============  =====  =====================

The two unflagged errors of the +2 % stream go away with the Viterbi detector. These are
model figures from ``accuracy.py lock``, and no million-bit stream with the Viterbi
detector selected has run on the RTL. On the model of ``make targets-model`` the -2 %
stream with the threshold detector sends the same pair as the +2 % stream, and the two
lock at 852 and 1,620 bits. The next section explains the pair.

Noise errors of the threshold detector
--------------------------------------

The archive row is the densest format (cutoff 0.275 per bit) and has the strongest analog
boost, so the threshold detector sees small margins at the ends of runs. At 26 dB the
noise at the true bit instants is 10.4 sample units RMS, while the noise-free sample of a
bit next to a transition can lie within 30 units of the slicing level. A wrong decision
that leaves a run of one bit is repaired by the RLL corrector. A wrong decision on the
first or last bit of a run of three or more moves one transition by one bit and leaves
every run legal. Nothing can see it, so the pair of transitions leaves unflagged.

The million-bit archive lock streams of seeds 30 and 31 each send one such pair. We check
each with ``dv/model/noise_check.py``, which works on the stream's own ADC codes in two
ways. At the true bit instants it runs the float slicer, the bit-true threshold detector
with its corrector and the float MLSE, and it compares the samples with those of the same
stream generated without noise. It also runs the top model on the codes from 20,000 bits
before the bit to 10,000 bits after it, as generated, without noise, without the offset,
with the Viterbi detector selected and with the noise redrawn from three other seeds
(``noise_seed`` of the channel generator, which keeps the data). ``make
model-noise-lock_ARC_30``, ``make model-noise-lock_ARC_31`` and ``make
model-noise-lock_slow_ARC_31`` run it at the three bits.

.. table:: The wrong bit of each stream, in sample units, ``make model-noise-*``

   =======================================  ===============  ===============  ===============
   Figure                                   Seed 30,         Seed 31,         Seed 31,
                                            ``lock``         ``lock``         ``lock_slow``
   =======================================  ===============  ===============  ===============
   Wrong NRZ bit (transmitted level)        513,303 (mark)   900,243 (space)  321,625 (mark)
   Noise-free sample at the true instant    +44.5            -46.9            +44.4
   Sample with noise at the true instant    -2.6             -1.7             +5.0
   Noise over its RMS at that position      -47.1 / 10.63    +45.2 / 10.63    -39.4 / 12.03
   Bit-true detector at the true instant    wrong            right            right
   Float MLSE                               right            right            right
   Top model, window as generated           -1, wrong        -1, right        -2, wrong
   =======================================  ===============  ===============  ===============

In each case the noise alone moves the sample by 3.3 to 4.4 times its RMS, from about
45 units to within 5 units of the slicing level. The timing and baseline loops then add
their own small deviation from the true instants, about 3 units RMS if it is independent
of the noise (from the RMS figures below). On the seed-31 ``lock_slow`` codes the window's
sample is 7 units below the true instant's, and that carries it across. The full seed-31
``lock`` stream decides bit 900,243 wrong (``make model-lock_ARC_31``), while the window
run of the same codes starts from other loop states and decides it right at -1, 0.7 units
from the true instant's sample. With the noise removed, with the Viterbi detector
selected and without the offset, no window sends a wrong bit. With the noise redrawn from
seeds 1, 2 and 3 the bit is right in every window, and one of those nine windows sends a
pair of its own elsewhere (bit 325,185 with seed 3 on the seed-31 ``lock_slow`` data).

Note that the channel generator draws its noise on the bit grid, so the ``lock`` and
``lock_slow`` streams of one seed carry the same noise on every bit (:doc:`model`, Optics,
noise and the ADC). The two seed-30 streams show one noise event, and the ``lock_slow``
stream sends the same pair. On seed 31 the two
streams sample that noise at other instants and each met a near miss of its own.

The same tools give the rate of such errors over a whole stream. The noise RMS depends on
where a bit lies between ADC samples, from 12.0 units on a sample to 9.2 units half way,
because the interpolator averages two samples in between. The expected counts add up the
Gaussian tail of each bit's noise-free margin at its own RMS. A float slicer error is
hidden when every run around it stays legal, and only an end bit of a run of three or
more can be hidden that way. In the closed loop the detector's samples spread 10.9 to
11.0 units RMS about the noise-free ones after lock, against 10.4 to 10.6 at the true
instants on the same bits, and the last column scales each bit's RMS by that ratio.

.. table:: Threshold detector on the archive row at 26 dB, about 974,400 bits per stream

   ======================  ============  ==========  ========  ====  ================
   Stream                  Float slicer  Hidden      Bit-true  MLSE  Hidden expected,
                           (expected)    (expected)  detector        closed loop
   ======================  ============  ==========  ========  ====  ================
   ``lock``, seed 30       9 (7.3)       1 (0.30)    1         0     0.58
   ``lock``, seed 31       11 (7.4)      0 (0.29)    0         0     0.55
   ``lock_slow``, seed 31  4 (7.2)       0 (0.27)    0         0     0.56
   ======================  ============  ==========  ========  ====  ================

So the threshold detector on the archive row at 26 dB leaves about one unflagged pair in
1.7 million bits from noise in the closed loop, and the three noise events found on the
four million-bit streams of seeds 30 and 31 are within what that rate gives. No loop state,
corrector rule or setting is behind them. The erasure rule does not cover them, because
the lock-quality check judges windows and a single shifted transition barely moves a
window's residuals. The Viterbi detector and the float MLSE decide every one of these
bits right. Where the ECC must not see such errors, the Viterbi detector has to be
selected on the archive row.

Lock time on every seed
-----------------------

The lock target asks for frequency and phase lock within 4,000 channel bits from a 2 %
offset at every rate. One seed per row hides late locks, so ``dv/model/lock_seeds.py``
runs the ``lock`` (+2 %) and ``lock_slow`` (-2 %) streams of ``gen_case.py`` on every row
and on many seeds. Each stream has 20,000 bits at 26 dB with 0.5 % sinusoidal rate
modulation over 50,000 bits, and its seed also sets the starting phase of the channel. The
rows run with their own mode tables and the threshold detector, as in the lock tests. The
lock time and the first unflagged bit are defined in :doc:`test_plan` (Lock time).
``make targets-lock-seeds`` runs seeds 30 to 39 and fails if a stream locks later than
4,000 bits, slips or sends an unflagged wrong bit. Its 200 streams took 13 minutes 30
seconds with three workers on a shared machine:

.. code-block:: sh

   PYTHONPATH=dv/model python3 dv/model/lock_seeds.py --seeds 30 31 32 33 34 35 36 37 38 39 \
       --jobs 3 --json build/sweep/lock_seeds.json

Two rules of the timing loop and the baseline loop keep acquisition short. The
digital-sum term of the baseline loop takes no step while the timing loop is in FREQ_ACQ
(:doc:`units/asym`). The decisions of that state are taken at the wrong rate, and a
baseline that follows their imbalance moves the slicing level by about one sample unit,
which changes the run lengths that stage 1 of the frequency detector counts. In PHASE_ACQ
the fourth failed lock test sends the loop back to FREQ_ACQ (:doc:`units/timing_loop`,
``PHASE_ACQ_TRIES``), because a loop that stage 1 released at the wrong frequency can keep
its violation count under ``LOSS_VIOL_LIMIT`` while every lock window fails. BD2 with seed
30 at +2 % is such a stream. Its framer finds a sync only at every other frame, so stage 2
cannot correct it either.

Results
~~~~~~~

For each row and sign ``make targets-lock-seeds`` reports how many of the ten streams lock
within 4,000 bits, the median and the worst lock with its seed, and the first unflagged bit
of the slowest stream. It takes the lock from the last entry to TRACK. On the current model
every one of the 200 streams locks within 4,000 bits, the worst at 3,062 bits (ARC at +2 %,
seed 31), and no stream loses lock, slips or sends an unflagged wrong bit.

.. table:: Lock over seeds 30 to 39, 20,000 bits at 26 dB, ``make targets-lock-seeds``

   ====  ======  =======  =============  =======  ===============
   Row   Offset  Within   Worst (seed)   Median   First unflagged
                 4,000                              (slowest)
   ====  ======  =======  =============  =======  ===============
   CD1   +2 %    10       888 (37)       629      1,877
   CD1   -2 %    10       893 (35)       758      1,846
   CD8   +2 %    10       847 (31)       649      1,509
   CD8   -2 %    10       786 (32)       611      1,695
   CD24  +2 %    10       694 (30)       562      1,259
   CD24  -2 %    10       852 (31)       607      1,509
   DVD1  +2 %    10       887 (32)       716      2,797
   DVD1  -2 %    10       1,124 (36)     742      3,560
   DVD4  +2 %    10       879 (34)       774      3,092
   DVD4  -2 %    10       1,061 (34)     644      3,092
   DVD8  +2 %    10       1,453 (37)     688      3,233
   DVD8  -2 %    10       1,361 (31)     694      3,802
   BD1   +2 %    10       790 (35)       584      4,077
   BD1   -2 %    10       840 (37)       677      4,185
   BD2   +2 %    10       1,055 (35)     720      4,077
   BD2   -2 %    10       1,081 (38)     737      4,357
   BD4   +2 %    10       966 (34)       802      4,000
   BD4   -2 %    10       865 (38)       608      4,357
   ARC   +2 %    10       3,062 (31)     2,114    4,930
   ARC   -2 %    10       1,449 (38)     1,134    4,357
   ====  ======  =======  =============  =======  ===============

Clean data does not dip under the dropout level. At the recommended levels ``make
defect-sweep`` finds no word under the level on 120 clean lock streams at 26 dB, twelve per
row (:doc:`units/defect`, Recommended settings), so a late lock from a defect flag on a
stream without a defect is not expected.

Three streams of these seeds once lost lock after a re-init of every adaptive loop. They
run on the RTL as top-level tests under ``make targets`` and now lock at 972 bits
(``top_lock_slow_short_CD24_38``), 1,074 bits (``top_lock_short_ARC_39``) and 932 bits
(``top_lock_slow_short_CD8_35``), with the first unflagged bit at 1,928, 3,820 and 1,846,
no slip and no unflagged wrong bit. The other 28 streams of that group were not run on the
current RTL.

``make targets-lock-seeds-no-reinit`` runs the same streams with the check's re-inits
dropped (``lock_seeds.py --no-reinit``). The check still judges its windows and erases,
so the first unflagged bit shows when it would first let bits through. Without the
re-inits these three streams lock again at 3,535 bits (CD8), 1,714 (CD24) and 2,468 (ARC),
with the first unflagged bit at 2,434, 2,516 and 7,684. These figures also come from a
model without the current dropout levels, violation counts and verdict queue.

.. code-block:: sh

   PYTHONPATH=dv/model python3 dv/model/lock_seeds.py --seeds 30 31 32 33 34 35 36 37 38 39 \
       --no-reinit --jobs 3 --json build/sweep/lock_seeds_no_reinit.json

Besides the slowest stream of every row and sign, nine more streams of these seeds run as
top-level tests under ``make targets`` (``top_lock_slow_short_CD1_32`` or
``top_lock_short_DVD8_36``, for example), and ``top_lock_short_BD2_30``,
``top_lock_short_BD4_35`` and ``top_lock_short_ARC_33`` run in CI. Each is checked beat
for beat and then with the lock target of ``measure.py``, which counts HOLD as locked.
A test takes 20 to 240 seconds on a loaded machine, so the 28 of ``make targets`` would add
far more than two minutes to CI.

Silent-failure sweep
--------------------

A silent failure is an unflagged wrong bit that the detector's own noise does not
explain. ``dv/model/silent_sweep.py`` looks for them on every row with the Viterbi
detector selected. Each stream has 20,000 bits, and the SNR is counted from the operating
point of the row's target (10.96 dB for the CD and DVD rows, 10.41 dB for BD1, BD2 and
BD4, and 11.76 dB for ARC). The streams are:

- offsets of 0, +2 % and -2 % at every SNR step, the last two with 0.5 % rate modulation
  over 50,000 bits;
- marks 10 % long and 10 % short, a DC step of 10 ADC codes at the middle bit, and a
  dropout and a bright defect of 500 bits at the middle bit, all from +2 % with the
  modulation and with the envelope settings of the defect tests.

A stream fails when it slips after lock, sends a frame off a transmitted frame start with
a bit neither erased nor under ``frame_error`` (``misframed_unflagged``), sends an
unflagged bit that never lines up with the transmitted bits, sends an unflagged wrong bit inside a defect, or
sends more than 16 wrong bits in a window of 256 output bits (windows before the first
clean alignment are judged at that alignment). The last rule separates a loop that has
lost its signal from isolated detection errors. From the operating point up, a stream
also fails when it does not lock within 4,000 bits (``lock_bits`` of ``measure.py``).
A frame wholly erased or under ``frame_error`` does not fail, because the ECC discards
it (:doc:`interface`, Erasures and frame errors), and ``measure.py`` has none of its bits
to line up, so it can only place such a frame by the offset of its neighbours. The
``top_sweep_*`` streams carry the same rule. Note that the burst rule counts the bits of
a packet that ends in ``frame_error`` as unflagged, where ``measure.py`` counts them as
erased. Every failing stream is also a top-level test (below), which ``measure.py`` judges.

``make targets-sweep`` runs the full grid: SNR steps of -3, -2, -1, 0, +3 and +6 dB and no
noise for the offsets, and 0 and +3 dB and no noise for the stresses, with ``SWEEP_SIZE``
seeds per point (1 by default, seeds from 100). ``SWEEP_GRID=reduced`` keeps the steps -3,
0 and +6 dB and no noise for the offsets and the operating point for the stresses. The
full grid with one seed (360 streams) took 40 minutes with two workers on a shared machine:

.. code-block:: sh

   PYTHONPATH=dv/model python3 dv/model/silent_sweep.py --size 1 --grid full --jobs 2 \
       --json build/sweep/silent_sweep_full.json

In the tables a stream counts as unflagged when any of its output is unflagged, and as
judged when it runs at or above the operating point, where the lock target applies. The
silent column counts the streams that fail a rule other than the lock.

.. table:: Silent-failure sweep, full grid, seed 100

   ====  =======  =========  ======  ============  =======  =====  =========  ==========  =========
   Row   Streams  Unflagged  Judged  Within 4,000  Silent   Slips  Misframed  Burst bits  In defect
   ====  =======  =========  ======  ============  =======  =====  =========  ==========  =========
   CD1   36       15         27      11            1        0      2          28          0
   CD8   36       26         27      21            1        0      3          168         0
   CD24  36       19         27      17            1        0      5          682         0
   DVD1  36       19         27      18            0        0      0          0           0
   DVD4  36       17         27      16            0        0      0          0           0
   DVD8  36       13         27      11            0        0      0          0           0
   BD1   36       21         27      20            0        0      0          0           0
   BD2   36       20         27      11            0        0      0          0           0
   BD4   36       17         27      14            0        0      0          0           0
   ARC   36       15         27      12            0        0      0          0           0
   ====  =======  =========  ======  ============  =======  =====  =========  ==========  =========

No stream slips, sends an unflagged bit that never lines up or sends an unflagged wrong
bit inside a defect. Below the operating point no stream sends a single unflagged bit. At
and above it 151 of the 270 judged streams lock within 4,000 bits: 3 of 80 at the
operating point, 43 of 80 at +3 dB, 28 of 30 at +6 dB and 77 of 80 without noise. Of the
119 late streams, 88 (69 at the operating point and 19 at +3 dB) never hold TRACK and
stay erased to the end, the missed target of `Closed loop at the operating point`_, which
``top_op_lock_*`` and ``top_op_dropout_*`` already carry. The other 31 lock late or lose
lock with some output unflagged. Each of them, and each of the 18 such streams of seeds 101
and 102 on the reduced grid, is a top-level test under ``make targets``, named
``top_sweep_<row>_<condition>_<step>_<seed>`` after the ``gen_case.py`` scenario
``sweep_<condition>_<step>`` (:doc:`model`, Test cases). All 49 matched the model beat for
beat on the RTL, and all fail their targets and are listed in ``dv/known_failures.txt``.
Isolated detection errors are rare: BD2 with marks 10 % short at the operating point sends
2 unflagged wrong bits, and no other stream sends any outside the failures below.

``make targets-sweep SWEEP_SIZE=3 SWEEP_GRID=reduced`` (510 streams) was run as the full
grid's seed-100 streams at the reduced grid's points and a run of seeds 101 and 102 alone
(340 streams, 28 minutes with two workers), which together hold the same 510 streams:

.. code-block:: sh

   PYTHONPATH=dv/model python3 dv/model/silent_sweep.py --size 2 --first-seed 101 \
       --grid reduced --jobs 2 --json build/sweep/silent_sweep_reduced_101.json

.. table:: Silent-failure sweep, reduced grid, seeds 100 to 102

   ====  =======  =========  ======  ============  =======  =====  =========  ==========  =========
   Row   Streams  Unflagged  Judged  Within 4,000  Silent   Slips  Misframed  Burst bits  In defect
   ====  =======  =========  ======  ============  =======  =====  =========  ==========  =========
   CD1   51       18         42      18            0        0      0          0           0
   CD8   51       39         42      21            4        0      11         1,102       0
   CD24  51       18         42      17            0        0      0          0           0
   DVD1  51       18         42      18            0        0      0          0           0
   DVD4  51       18         42      18            0        0      0          0           0
   DVD8  51       18         42      18            0        0      0          0           0
   BD1   51       21         42      19            0        0      0          0           0
   BD2   51       22         42      17            0        0      0          0           0
   BD4   51       17         42      15            0        0      0          0           0
   ARC   51       13         42      13            0        0      0          0           0
   ====  =======  =========  ======  ============  =======  =====  =========  ==========  =========

On the reduced grid 174 of the 420 judged streams lock within 4,000 bits: 5 of 240 at the
operating point, 79 of 90 at +6 dB and all 90 without noise. Of the 246 late streams 218
never hold TRACK and stay erased. Four streams fail the silent-failure rules, all on CD8 at
the operating point (seed 100 from +2 %, and seed 102 from +2 %, from -2 % and with the
bright defect). Below the operating point no stream sends an unflagged bit, and no stream
slips or sends an unflagged wrong bit inside a defect.

Six streams fail the silent-failure rules (three of the full grid and three more of seed
102), and none of them sends a wrong bit. We lined up each 256-bit window of their output
with the transmitted bits on its own:

- CD8 from +2 % at the operating point (``top_sweep_CD8_plus_0_100``) holds TRACK from bit
  3,104 and loses it at 10,272. It locks again at 18,154, and after the erased stretch
  between the two its output lines up 102 bits away from where it did before. At that
  alignment all 524 unflagged bits after the relock and every frame start match.
  ``silent_sweep.py`` and ``measure.py`` follow the alignment only within 48 bits of the
  last one, so they count 168 of those bits as wrong and 3 frames (2 with unflagged bits)
  as misframed.
- CD24 with the DC step at +3 dB (``top_sweep_CD24_dc_p3_100``) does the same. The step at
  bit 10,000 breaks lock at 10,362, the loop locks again at 16,618, and the output moves
  by 120 bits over the erased stretch. The 694 bits that ``measure.py`` counts as wrong,
  among 2,084 unflagged bits after the relock, and the 5 misframed frames all match at the
  new alignment.
- CD1 at zero offset at +3 dB (``top_sweep_CD1_zero_p3_100``) holds TRACK from 4,275 to
  7,347 and from 14,527 to 15,295 and ends in FREQ_ACQ. Its 2 frames off a transmitted
  frame start both close with ``frame_error``, and the 28 bits the sweep counts in a burst
  are in those packets. ``measure.py`` finds no unflagged wrong bit.
- CD8 from -2 % at the operating point with seed 102 (``top_sweep_CD8_minus_0_102``) is
  the CD8 case again. TRACK from 2,661 is lost at 6,245, the loop locks again at 15,934,
  and the output moves by 271 bits over the erased stretch. The 934 bits counted as wrong
  and the 6 misframed frames (5 with unflagged bits) all match at the new alignment.
- CD8 from +2 % and with the bright defect at the operating point with seed 102
  (``top_sweep_CD8_plus_0_102`` and ``top_sweep_CD8_bright_0_102``) hold their first TRACK
  only from 2,920 to 3,432, and the framer starts one frame there off a transmitted frame
  start (bits 2,983 and 2,987). Every bit of that frame is erased. They lock again at
  16,522 and 14,170.

The late streams fall into a few kinds (figures from the top-level tests):

.. table:: Late streams of the sweeps that send output

   ====  =============  ========  ====  ======  ===============  ================================================
   Row   Stream         Step      Seed  Lock    First unflagged  TRACK (bits)
   ====  =============  ========  ====  ======  ===============  ================================================
   CD1   +2 %           +3 dB     100   none    none             15,782 to 19,110
   CD1   -2 %           +3 dB     100   none    none             1,665 to 10,369, 11,585 to 13,633, 15,779 to 19,107
   CD1   DC step        +3 dB     100   none    none             12,253 to 14,045
   CD8   offset 0       0 dB      100   none    none             4,023 to 11,191
   CD8   marks long     0 dB      100   13,688  none             2,848 to 10,272, from 13,688
   CD8   marks short    0 dB      100   4,282   7,170            from 4,282
   CD8   DC step        0 dB      100   none    none             3,104 to 10,272
   CD8   offset 0       0 dB      101   4,688   none             from 4,688
   CD8   +2 %           0 dB      101   16,372  17,540           1,924 to 13,444, from 16,372
   CD8   -2 %           0 dB      101   none    none             3,692 to 10,860
   CD8   marks long     0 dB      101   none    none             2,256 to 10,448
   CD8   marks short    0 dB      101   14,089  none             1,849 to 13,369, from 14,089
   CD8   DC step        0 dB      101   16,372  17,540           1,924 to 13,444, from 16,372
   CD8   dropout        0 dB      101   none    none             1,924 to 10,820
   CD8   bright defect  0 dB      101   none    none             1,924 to 10,816
   CD8   marks long     0 dB      102   6,782   16,054           from 6,782
   CD8   marks short    0 dB      102   none    none             2,076 to 15,900
   CD24  marks short    +3 dB     100   5,791   7,003            from 5,791
   CD24  -2 %           +6 dB     101   4,358   4,902            from 4,358
   DVD1  -2 %           +3 dB     100   4,506   7,098            1,142 to 1,910, from 4,506
   DVD4  marks short    +3 dB     100   5,030   7,618            from 5,030
   DVD8  dropout        +3 dB     100   15,452  17,514           6,268 to 6,524, from 15,452
   DVD8  bright defect  +3 dB     100   15,710  17,514           6,268 to 6,524, from 15,710
   BD1   marks long     0 dB      100   12,471  15,009           from 12,471
   BD1   -2 %           +6 dB     101   4,860   8,338            from 4,860
   BD2   +2 %           +3 dB     100   6,000   9,213            from 6,000
   BD2   -2 %           +3 dB     100   4,324   7,281            from 4,324
   BD2   -2 %           +6 dB     100   4,331   7,281            from 4,331
   BD2   marks long     0 dB      100   15,655  18,873           from 15,655
   BD2   marks short    0 dB      100   12,811  15,009           from 12,811
   BD2   DC step        +3 dB     100   6,000   10,800           from 6,000
   BD2   dropout        +3 dB     100   6,000   9,213            from 6,000
   BD2   bright defect  +3 dB     100   6,000   9,213            from 6,000
   BD2   marks long     no noise  100   4,070   7,281            from 4,070
   BD2   +2 %           0 dB      102   11,172  14,388           from 11,172
   BD2   marks long     0 dB      102   9,241   15,993           from 9,241
   BD4   offset 0       +6 dB     100   6,273   9,213            from 6,273
   BD4   dropout        +3 dB     100   12,737  16,893           1,672 to 10,816, from 12,737
   BD4   bright defect  +3 dB     100   15,671  18,873           1,672 to 10,816, from 15,671
   BD4   offset 0       +6 dB     102   11,222  14,388           from 11,222
   ARC   DC step        +3 dB     100   none    none             3,824 to 10,224
   ARC   marks long     no noise  100   5,015   7,281            from 5,015
   ARC   DC step        no noise  100   none    none             2,822 to 10,246
   ====  =============  ========  ====  ======  ===============  ================================================

On the d = 2 rows at the operating point and +3 dB the loop loses a TRACK it held for
several thousand bits (CD8 at 10,272 to 15,900, CD1 at 10,369) and relocks late or not at
all. The BD rows, the archive row and CD24 stay in FREQ_ACQ or PHASE_ACQ past 4,000 bits on
some streams: with marks 10 % long or short, even without noise on BD2 (4,070 bits) and ARC
(5,015), from -2 % at +6 dB on BD2, BD1 and CD24 (4,331, 4,860 and 4,358), and at zero
offset on BD4 at +6 dB (6,273 and 11,222). The DC step breaks lock on CD24 at +3 dB (at
10,362) and on the archive row at +3 dB and without noise (at 10,224 and 10,246), which
does not lock again within the stream. On BD4 at +3 dB the loop coasts through the dropout
and the bright defect in HOLD, returns to TRACK and loses it at 10,816, and output resumes
4,509 and 8,373 bits after the defect against 300 for the defect target. On CD8 at the
operating point with seed 101 the loop loses lock just after the dropout and the bright
defect (10,820 and 10,816) and no output resumes. DVD8 at +3 dB had already lost lock when
the defect came (TRACK from 6,268 to 6,524) and locks at 15,452 and 15,710.

Streams run again by name
~~~~~~~~~~~~~~~~~~~~~~~~~

DVD4 from -2 % at 16.96 dB with seed 100 (``gen_case.py --scenario sweep_minus_p6 --row
DVD4 --seed 100``, then ``measure.py``) locks at 3,147 bits, sends its first unflagged bit
at 5,610 and sends no unflagged wrong bit and no frame off a transmitted frame start. The
sweep gives the same figures for it. The dropout streams at the operating point of CD8,
BD1 and BD2 send no unflagged wrong bit either: CD8 locks at 3,104 bits, and BD1 and BD2
stay erased to the end.

The long DC-step streams of ``make targets`` ran on the model with ``gen_case.py`` and
``measure.py`` (about 4, 4 and 6 minutes):

.. table:: Long DC-step streams on the model, step of 10 codes at the middle bit

   =============================================  =======  =====  ========  ===============  =========
   Test                                           Bits     Lock   Baseline  First unflagged  Unflagged
                                                                  (units)                    wrong bits
   =============================================  =======  =====  ========  ===============  =========
   ``top_asym_dc_step_bypass_ARC_shift8_long``    200,000  788    5.5       140,473          0
   ``top_asym_dc_step_bypass_ARC_cross_long``     200,000  788    3.6       140,473          0
   ``top_asym_dc_step_bypass_DVD8_cross_long``    400,000  448    3.5       380,544          0
   =============================================  =======  =====  ========  ===============  =========

Each keeps lock through the step without a slip. The first stream, written with
``CROSS_SHIFT`` 0, leaves the baseline 5.5 units from its level against 4 and stays a known
failure. The two at the recommended shifts meet their targets. In all three the
lock-quality check erases 1.5 to 2.6 % of the output, the last of it up to bit 140,473 on
ARC and 380,544 on DVD8. On the RTL all three matched the model beat for beat with the
same figures (``make test-<name>``, 100, 137 and 230 seconds).


CI subset and full runs
-----------------------

``dv/model/tests/test_detectors.py`` runs in ``make model`` and holds the CI-sized form of
these figures, all with the loop open:

- on 100,000 DVD8 bits with seed 21, the model's error rate at 10.5 dB must not exceed the
  float MLSE's at 10.0 dB, and the Viterbi detector must make fewer than a twentieth of the
  threshold detector's errors;
- on 60,000 DVD8 bits at 11 dB with a quarter bit of asymmetry, the adapted levels must
  give at most a quarter of the errors of frozen ones;
- on BD4 at 16 dB both detectors must give the bits of one index to the detector select.

The full runs belong to ``make targets``, which depends on ``make targets-accuracy`` (the
three curves and both asymmetry sweeps), ``make targets-lock-seeds``, ``make
targets-lock-seeds-no-reinit`` and ``make targets-sweep``. The DVD8 curve took about 16
minutes and each asymmetry sweep about 7. The lock and silent-failure sweeps use three
worker processes unless told otherwise (``--jobs``). In its last run ``make
targets-sweep`` failed on the 119 streams of the full grid that miss a rule above (246 of
the reduced grid with three seeds).
