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

The curves, sweeps and closed-loop runs on this page were measured before the lock-quality
check joined the model and were not rerun.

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
erasures are not used here.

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
model figures, and no million-bit stream with the Viterbi detector selected has run on
the RTL.

Lock time on every seed
-----------------------

The lock target asks for frequency and phase lock within 4,000 channel bits from a 2 %
offset at every rate. One seed per row hides late locks, so ``dv/model/lock_seeds.py``
runs the ``lock`` (+2 %) and ``lock_slow`` (-2 %) streams of ``gen_case.py`` on every row
and on many seeds. Each stream has 20,000 bits at 26 dB with 0.5 % sinusoidal rate
modulation over 50,000 bits, and its seed also sets the starting phase of the channel. The
rows run with their own mode tables and the threshold detector, as in the lock tests. The
lock time and the first unflagged bit are defined in :doc:`test_plan` (Lock time).
``make targets-lock-seeds`` runs seeds 30 to 39 (200 streams, about 10 minutes with three
workers) and fails if a stream locks later than 4,000 bits, slips or sends an unflagged
wrong bit.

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

Both tables below were measured with an earlier form of the lock-quality check, before its
final rules, and were not rerun.

With the check's re-inits
~~~~~~~~~~~~~~~~~~~~~~~~~

On the full model only 32 of the 200 streams stayed in TRACK to the end, and 174 lost lock
at least once. The check's re-inits caused this, because with them dropped (below) only
three streams lose lock. A failed window re-initialized the baseline or the taps and
levels, a loss of lock re-initializes all of them, and on most streams of the DVD, BD and
archive rows the restarted loops broke lock again. No stream slipped or sent an unflagged
wrong bit, and 169 streams sent no unflagged bit at all. Every row has ten streams, and a
stream that locks late here (CD1 at +2 % with seed 36 at 12,772 bits, for example) lost
lock once or more before it.

.. table:: Streams that lock, full model, ``make targets-lock-seeds``

   ====  ======  ======  ============  =========  =============
   Row   Offset  Locked  Within 4,000  Lost lock  Any unflagged
   ====  ======  ======  ============  =========  =============
   CD1   +2 %    3       2             8          3
   CD1   -2 %    3       3             7          4
   CD8   +2 %    7       6             4          8
   CD8   -2 %    7       7             3          7
   CD24  +2 %    4       3             7          4
   CD24  -2 %    5       5             5          5
   DVD1  +2 %    1       0             10         0
   DVD1  -2 %    0       0             10         0
   DVD4  +2 %    0       0             10         0
   DVD4  -2 %    0       0             10         0
   DVD8  +2 %    2       0             10         0
   DVD8  -2 %    0       0             10         0
   BD1   +2 %    0       0             10         0
   BD1   -2 %    0       0             10         0
   BD2   +2 %    0       0             10         0
   BD2   -2 %    0       0             10         0
   BD4   +2 %    0       0             10         0
   BD4   -2 %    0       0             10         0
   ARC   +2 %    0       0             10         0
   ARC   -2 %    0       0             10         0
   ====  ======  ======  ============  =========  =============

Timing loop without the re-inits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

To measure the lock itself we run the same streams with the check's re-inits dropped
(``lock_seeds.py --no-reinit``, ``make targets-lock-seeds-no-reinit``). The check still
judges its windows and erases, so the first unflagged bit shows when it would first let
bits through. Every stream of every row then locks within 4,000 bits, and no stream slips
or sends an unflagged wrong bit.

.. table:: Bits to lock without the check's re-inits, ``make targets-lock-seeds-no-reinit``

   ====  ======  ======  ============  ===============
   Row   Offset  Median  Worst (seed)  First unflagged
   ====  ======  ======  ============  ===============
   CD1   +2 %    847     1,322 (37)    1,877
   CD1   -2 %    887     1,202 (32)    2,283
   CD8   +2 %    952     1,327 (37)    1,877
   CD8   -2 %    976     1,531 (35)    2,434
   CD24  +2 %    653     1,144 (37)    1,877
   CD24  -2 %    1,097   1,714 (38)    2,516
   DVD1  +2 %    1,053   1,295 (31)    7,171
   DVD1  -2 %    1,032   1,460 (31)    4,792
   DVD4  +2 %    886     2,056 (35)    17,936
   DVD4  -2 %    1,110   1,920 (32)    none
   DVD8  +2 %    1,044   2,474 (36)    13,782
   DVD8  -2 %    1,032   1,729 (35)    11,189
   BD1   +2 %    753     1,098 (30)    13,378
   BD1   -2 %    882     1,354 (35)    13,946
   BD2   +2 %    885     1,975 (30)    11,851
   BD2   -2 %    1,118   1,474 (37)    10,042
   BD4   +2 %    1,092   1,148 (39)    12,484
   BD4   -2 %    1,068   1,627 (34)    18,423
   ARC   +2 %    1,460   2,936 (33)    none
   ARC   -2 %    1,814   2,506 (35)    none
   ====  ======  ======  ============  ===============

The slowest stream is ARC at +2 % with seed 33 (2,936 bits). BD2 with seed 30 locks at
1,975 bits and BD4 with seed 35 at 882. Three streams lose their first TRACK and lock
again (CD8 and CD24 at -2 % with seeds 35 and 38, ARC at +2 % with seed 39). On 31 streams
the check erases every bit to the end, all ten archive streams of each sign among them,
so their first unflagged bit is given as none.

The worst stream of every row and sign runs on the RTL as a 20,000-bit top-level test under
``make targets`` (``top_lock_short_CD1_37`` or ``top_lock_slow_short_CD1_32``, for
example), next to ``top_lock_short_BD2_30``, ``top_lock_short_BD4_35`` and
``top_lock_short_ARC_33`` in CI, each with the lock target of ``measure.py``. In the CI
run of this release the three CI streams locked at 1,979, 886 and 2,940 bits with no slip
and no unflagged error (``make test``). The other 18 were not run on this release.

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

A stream fails when it slips after lock, misframes a frame, sends an unflagged bit that
never lines up with the transmitted bits, sends an unflagged wrong bit inside a defect, or
sends more than 16 wrong bits in a window of 256 output bits (windows before the first
clean alignment are judged at that alignment). The last rule separates a loop that has
lost its signal from isolated detection errors. In the run below no stream without a
failure sent more than 14 unflagged wrong bits in all (CD8 with the DC step at its
operating point).

``make targets-sweep`` runs the full grid: SNR steps of -3, -2, -1, 0, +3 and +6 dB and no
noise for the offsets, and 0 and +3 dB and no noise for the stresses, with ``SWEEP_SIZE``
seeds per point (1 by default, seeds from 100). ``SWEEP_GRID=reduced`` keeps the steps -3,
0 and +6 dB and no noise for the offsets and the operating point for the stresses. The
table gives the reduced grid with one seed (170 streams). A stream counts as locked when
any of its output is unflagged.

.. table:: Silent-failure sweep, reduced grid, seed 100

   ====  =======  ======  =======  =====  =========  ==========  =========  =========
   Row   Streams  Locked  Failing  Slips  Misframed  Burst bits  Unaligned  In defect
   ====  =======  ======  =======  =====  =========  ==========  =========  =========
   CD1   17       7       0        0      0          0           0          0
   CD8   17       16      1        0      0          0           0          1
   CD24  17       10      0        0      0          0           0          0
   DVD1  17       9       0        0      0          0           0          0
   DVD4  17       10      1        0      1          341         0          0
   DVD8  17       6       0        0      0          0           0          0
   BD1   17       10      1        0      0          0           0          9
   BD2   17       10      1        0      0          18          0          18
   BD4   17       6       0        0      0          0           0          0
   ARC   17       7       0        0      0          0           0          0
   ====  =======  ======  =======  =====  =========  ==========  =========  =========

At and below the operating point most streams stay erased to the end, because the loop
does not lock there (`Closed loop at the operating point`_), which is allowed below it but
misses the target at it. Every stream without noise locks within 4,000 bits. At 6 dB above
the operating point seven streams still lock later than that: ARC at zero offset and from
+2 % (6,621 and 4,763 bits), BD4 at zero offset (7,704) and from -2 % (4,565), and BD1,
BD2 and DVD4 from -2 % (4,286, 4,067 and 4,771 bits). Here the lock is the end of the last
erasure outside a defect, as ``measure.py`` gives it.

Four streams fail, and each of them lost lock once:

.. table:: Silent failures in the reduced sweep, seed 100

   ====  ===================  ========  ==================================================
   Row   Stream               SNR       Failure
   ====  ===================  ========  ==================================================
   CD8   dropout, +2 %        10.96 dB  1 unflagged wrong bit inside the dropout
   DVD4  offset -2 %          16.96 dB  341 unflagged wrong bits and 1 frame started off a
                                        transmitted frame start, before a loss of lock
   BD1   dropout, +2 %        10.41 dB  9 unflagged wrong bits inside the dropout
   BD2   dropout, +2 %        10.41 dB  18 unflagged wrong bits inside the dropout, all in
                                        one window (counted in both columns above)
   ====  ===================  ========  ==================================================

The DVD4 stream reaches TRACK at clock 1,994 while its output is wrong, sends its first
frames unflagged and loses lock at clock 2,782. In the BD1 and BD2 dropout streams the
timing loop drops TRACK 6 and 12 clocks before the defect detector first flags the
dropout, the defect flag then goes on and off every few clocks, and wrong bits inside the
dropout leave without a flag. The CD8 stream was not traced. The sweep ran on a model
without the lock-quality check and without framing confirmation, and it has not been run
with them. One seed per point is too few to show every failure. The lock stream of ARC
with seed 30 at 11.7 dB, for example, sends 223 wrong bits among its 1,020 unflagged bits
(`Closed loop at the operating point`_), while seed 100 stays erased.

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
worker processes unless told otherwise (``--jobs``). When last run, ``make
targets-lock-seeds`` failed on the streams that the check's re-inits kept from locking,
and ``make targets-sweep`` on the silent failures listed above.
