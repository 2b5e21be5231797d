Detector accuracy
=================

The accuracy target asks that the bit-true model's Viterbi detector reach a bit error rate
of 1e-4 within 0.5 dB of a floating-point MLSE on the PR(a,b,b,a) channel. We measure it
with ``dv/model/accuracy.py``, which runs two chains on the same channel streams and
counts NRZ bit errors against the transmitted bits.

The bit-true chain is the full top model (``top.Top``) with the Viterbi detector selected
and the row's own mode table (``formats.values``). Every unit runs as in the top-level
tests: the front end, the interpolator, the asymmetry unit with its baseline loop, the
defect detector and its freeze, the threshold detector with RLL correction, the adaptive
equalizer and the adaptive Viterbi detector. ``accuracy.Recorder`` keeps the Viterbi words
and the threshold copies that meet at the detector select, and each detector's bits are
counted from there. The floating-point chain is ``sw_model.mlse`` (see :doc:`model`). It
samples at the true bit instants, fits an 11-tap equalizer to the target by least squares
on the true bits and runs a floating-point Viterbi detector with squared-error metrics and
the ideal levels of a and b.

Open and closed loop
--------------------

The curve and the sweeps run with the timing loop open. ``Recorder`` drops every NCO
control word, so the NCO steps at the programmed period, and the stream has no frequency
offset and a channel phase that puts the instants on the bit edges (DVD8, phase 0.92) or
bit centres (BD4, 0.22), where the threshold detector's error rate is lowest. We open the
loop because the target compares detectors, and the MLSE is given the true instants too,
so both chains see the same ideal timing. With the loop closed the present timing-loop
settings lose lock on DVD8 at 14 dB (see `Closed timing loop`_), 3 dB above the SNR at
which the target is decided. The lock state machine still runs with the loop open, and
its lock and loss events in the log have no effect on the bits counted, because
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

.. list-table:: Bit error rate against SNR on DVD8, loop open (errors)
   :header-rows: 1

   * - SNR (dB)
     - Bits counted
     - Bit-true Viterbi
     - Float MLSE
     - Bit-true threshold detector
   * - 9.5
     - 358,790
     - 7.50e-4 (269)
     - 5.32e-4 (191)
     - 5.60e-2
   * - 10.0
     - 358,790
     - 3.99e-4 (143)
     - 3.01e-4 (108)
     - 4.58e-2
   * - 10.5
     - 717,580
     - 2.12e-4 (152)
     - 1.67e-4 (120)
     - 3.63e-2
   * - 11.0
     - 1,076,370
     - 9.76e-5 (105)
     - 9.48e-5 (102)
     - 2.82e-2
   * - 11.5
     - 1,793,950
     - 4.68e-5 (84)
     - 4.91e-5 (88)
     - 2.15e-2

Interpolating log10 of the rate linearly in SNR, the model crosses 1e-4 at 10.98 dB and
the MLSE at 10.95 dB, a gap of 0.03 dB, so the target is met. Taking the upper 95 % limit
of the model's rate against the lower limit of the MLSE's, the gap is 0.34 dB, still
inside 0.5 dB. The 1e-4 crossing lies between the 11.0 dB point (about 100 errors of each
detector in 1,076,370 bits) and the 10.5 dB point, so the rate claimed there rests on
counts of 100 or more. At 11.5 dB both detectors stop at 2,000,000 bits with fewer than
100 errors. Note that the float MLSE is not a strict bound. It uses fixed ideal levels,
while the model adapts its levels to what its power-of-two equalizer delivers, and at
11.5 dB the model is slightly ahead.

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

.. list-table:: PR(a,b,b,a), DVD8 at 11 dB, loop open, error rate (errors)
   :header-rows: 1

   * - Asymmetry (bits)
     - Viterbi, levels adapt
     - Viterbi, levels frozen
     - Threshold detector
     - Float MLSE
   * - -0.375
     - 1.28e-4 (23)
     - 3.65e-3 (654)
     - 3.69e-2
     - 3.57e-3 (641)
   * - -0.25
     - 1.11e-4 (20)
     - 1.14e-3 (205)
     - 3.20e-2
     - 1.08e-3 (194)
   * - -0.125
     - 6.69e-5 (12)
     - 3.73e-4 (67)
     - 2.91e-2
     - 2.56e-4 (46)
   * - 0
     - 1.00e-4 (18)
     - 2.06e-4 (37)
     - 2.75e-2
     - 7.80e-5 (14)
   * - +0.125
     - 1.17e-4 (21)
     - 5.24e-4 (94)
     - 2.97e-2
     - 2.56e-4 (46)
   * - +0.25
     - 1.56e-4 (28)
     - 1.61e-3 (289)
     - 3.37e-2
     - 1.00e-3 (180)
   * - +0.375
     - 3.01e-4 (54)
     - 4.68e-3 (840)
     - 3.92e-2
     - 3.87e-3 (695)

.. list-table:: PR(a,b,a), BD4 at 11 dB, loop open, error rate (errors)
   :header-rows: 1

   * - Asymmetry (bits)
     - Viterbi, levels adapt
     - Viterbi, levels frozen
     - Threshold detector
     - Float MLSE
   * - -0.375
     - 2.17e-4 (39)
     - 1.26e-2 (2267)
     - 5.10e-2
     - 2.51e-3 (450)
   * - -0.25
     - 1.39e-4 (25)
     - 5.75e-3 (1032)
     - 4.63e-2
     - 5.57e-4 (100)
   * - -0.125
     - 1.06e-4 (19)
     - 2.71e-3 (487)
     - 4.38e-2
     - 7.80e-5 (14)
   * - 0
     - 6.13e-5 (11)
     - 1.79e-3 (321)
     - 4.28e-2
     - 4.46e-5 (8)
   * - +0.125
     - 8.36e-5 (15)
     - 2.84e-3 (509)
     - 4.39e-2
     - 1.17e-4 (21)
   * - +0.25
     - 1.17e-4 (21)
     - 6.37e-3 (1142)
     - 4.68e-2
     - 5.30e-4 (95)
   * - +0.375
     - 2.01e-4 (36)
     - 1.39e-2 (2499)
     - 5.17e-2
     - 2.30e-3 (413)

On both targets the adaptive levels keep the error rate within a factor of three to four
of the symmetric channel up to 3/8 bit of asymmetry, while the float MLSE with its fixed
levels loses a factor of 50 (DVD8) to 56 (BD4). With frozen levels DVD8 degrades like the
MLSE. On BD4 the frozen levels give 1.8e-3 even without asymmetry and the threshold
detector 4.3e-2, where the earlier stand-in model, whose asymmetry unit passed words
unchanged, gave 8.9e-5 and 1.9e-2 on the same stream. The frozen levels are the initial
levels of the mode table (``LEVEL_A`` 100, ``LEVEL_B`` 200), and we have not yet found
why the full chain moves the BD4 samples away from them. The threshold detector stays two
orders of magnitude behind the Viterbi detector everywhere. Points with fewer than 100
errors carry the wide intervals that their counts imply (for example 11 errors in
179,395 bits is 3.1e-5 to 1.1e-4).

Closed timing loop
------------------

With the timing loop closed (``--loop closed``, 0.2 % frequency offset, channel phase 0.3,
the rows' mode tables) the same chain reads DVD8 cleanly at 16 dB but not at 14 dB, 3 dB
above the point where the Viterbi detector reaches 1e-4 with the loop open. One stream of
200,000 bits per point, seed 11:

.. code-block:: sh

   PYTHONPATH=dv/model python3 dv/model/accuracy.py curve --loop closed --row DVD8 \
       --snr 14 16 --bits 200000 --max-bits 200000
   PYTHONPATH=dv/model python3 dv/model/accuracy.py curve --loop closed --row BD4 \
       --snr 14 16 --bits 200000 --max-bits 200000

.. list-table:: Closed loop, lock events and error rates after bit 20,000 (errors)
   :header-rows: 1

   * - Row
     - SNR (dB)
     - Locks, losses
     - Viterbi
     - Threshold detector
   * - DVD8
     - 14
     - 30, 30
     - 0.49, not aligned
     - 0.49, not aligned
   * - DVD8
     - 16
     - 1, 0
     - 0 in 179,396
     - 3.8e-4 (68)
   * - BD4
     - 14
     - 2, 1
     - 0 in 179,395
     - 4.9e-3 (873)
   * - BD4
     - 16
     - 1, 0
     - 0 in 179,395
     - 1.2e-3 (220)

"Not aligned" means the output does not keep one offset to the truth after bit 20,000,
so the error rate is that of unrelated bits. On DVD8 at 14 dB the loss-of-lock monitors
drop TRACK 30 times in the stream. The earlier stand-in model, without the asymmetry unit
and the defect freeze, also lost DVD8 at 14 and 15 dB, and it lost BD4 at 14 dB, which
the full chain now reads without a Viterbi error. The points at 13 and 15 dB were not run
again. Both commands exit non-zero, because two points that do not straddle 1e-4 give no
crossing. Lock acquisition and loss belong to the timing loop, and the table shows that
its settings, not the detector, decide where the read channel fails on DVD8.

Top level with the Viterbi detector
-----------------------------------

The lock streams of the archive row run for one million bits with each detector
selected, with the same seed as ``make targets``, loop closed as in every top-level test:

.. code-block:: sh

   PYTHONPATH=dv/model python3 dv/model/accuracy.py lock --row ARC --scenario lock \
       --seed 30 --bits 1000000
   PYTHONPATH=dv/model python3 dv/model/accuracy.py lock --row ARC --scenario lock_slow \
       --seed 30 --bits 1000000

.. list-table:: ARC lock streams on the full top model, 1,000,000 bits, seed 30, 26 dB
   :header-rows: 1

   * - Stream
     - Detector
     - Bits to lock
     - Slips
     - Unflagged bit errors
   * - +2 % (``lock``)
     - threshold
     - 941
     - 0
     - 2
   * - +2 % (``lock``)
     - Viterbi
     - 941
     - 0
     - 0
   * - -2 % (``lock_slow``)
     - threshold
     - 2,124
     - 0
     - 0
   * - -2 % (``lock_slow``)
     - Viterbi
     - 2,124
     - 0
     - 0

The two unflagged errors of the +2 % stream go away with the Viterbi detector. These are
model figures, and no million-bit stream with the Viterbi detector selected has run on
the RTL.

CI subset and full runs
-----------------------

``dv/model/tests/test_detectors.py`` runs in ``make model`` and holds the CI-sized form
of these figures, all with the loop open:

- on 100,000 DVD8 bits with seed 21, the model's error rate at 10.5 dB must not exceed
  the float MLSE's at 10.0 dB, and the Viterbi detector must make fewer than a twentieth
  of the threshold detector's errors;
- on 60,000 DVD8 bits at 11 dB with a quarter bit of asymmetry, the adapted levels must
  give at most a quarter of the errors of frozen ones;
- on BD4 at 16 dB both detectors must give the bits of one index to the detector select.

The three took 63 s together on a shared machine, and the whole of ``make model`` (83
tests) took 115 s. The full runs belong to ``make targets``, which depends on ``make
targets-accuracy`` (the curve and both sweeps). Here the curve took about 16 minutes and
each sweep about 7.
