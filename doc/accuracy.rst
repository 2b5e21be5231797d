Detector accuracy
=================

The accuracy target asks that the bit-true model's Viterbi detector reach a bit error rate
of 1e-4 within 0.5 dB of a floating-point MLSE on the PR(a,b,b,a) channel. We measure it
with ``dv/model/accuracy.py``, which runs two chains on the same channel streams and
counts NRZ bit errors against the transmitted bits.

The bit-true chain is the model that the RTL is held to: the front end, the interpolator,
the threshold detector with RLL correction, the adaptive equalizer and the adaptive
Viterbi detector, each stepped per word exactly as its unit page states, with the mode
table of the row (``formats.values``). The asymmetry unit passes the words through
unchanged here, because its baseline loop and limit equalizer are not modelled yet. The
floating-point chain is ``sw_model.mlse`` (see :doc:`model`). It samples at the true bit
instants, fits an 11-tap equalizer to the target by least squares on the true bits and
runs a floating-point Viterbi detector with squared-error metrics and the ideal levels of
a and b.

Both chains see the same timing. With the present mode tables the timing loop does not
hold lock on DVD8 or BD4 below 16 dB (see `Closed timing loop`_), so for the target the
bit-true interpolator runs open loop. The stream has no frequency offset, and its phase
is chosen so that the free-running NCO samples on the bit edges (DVD8, channel phase
0.92) or bit centres (BD4, 0.22), which is where the threshold detector's error rate is
lowest. The first 20,000 bits, where the equalizer and the levels settle, and the last
600 bits are not counted. Each detector's output is lined up with the truth by the best
match over a window, and a test checks that the Viterbi and threshold copies carry the
same index for the same bit.

Error rates are given with their error count, and ``accuracy.py`` also prints the 95 %
Clopper-Pearson interval of each. A point stops at 100 errors of both detectors or at
2,000,000 bits (1,793,950 counted).

Accuracy on PR(a,b,b,a)
-----------------------

DVD8 (PR(a,b,b,a), a = 60, b = 150, d = 2), streams of 200,000 bits from seed 11 upwards:

.. code-block:: sh

   PYTHONPATH=dv/model python3 dv/model/accuracy.py curve --row DVD8 \
       --snr 9 9.5 10 10.5 11 11.5 --bits 200000 --max-bits 2000000

.. list-table:: Bit error rate against SNR on DVD8
   :header-rows: 1

   * - SNR (dB)
     - Bits counted
     - Bit-true Viterbi
     - Float MLSE
     - Bit-true threshold detector
   * - 9.0
     - 179,395
     - 1.27e-3 (227)
     - 8.42e-4 (151)
     - 6.66e-2
   * - 9.5
     - 358,790
     - 7.36e-4 (264)
     - 5.32e-4 (191)
     - 5.59e-2
   * - 10.0
     - 358,790
     - 3.73e-4 (134)
     - 3.01e-4 (108)
     - 4.53e-2
   * - 10.5
     - 717,580
     - 1.88e-4 (135)
     - 1.67e-4 (120)
     - 3.58e-2
   * - 11.0
     - 1,076,370
     - 9.66e-5 (104)
     - 9.48e-5 (102)
     - 2.76e-2
   * - 11.5
     - 1,793,950
     - 4.46e-5 (80)
     - 4.91e-5 (88)
     - 2.10e-2

Interpolating log10 of the rate linearly in SNR, the model crosses 1e-4 at 10.97 dB and
the MLSE at 10.95 dB, a gap of 0.02 dB, so the target is met. Taking the upper 95 % limit
of the model's rate against the lower limit of the MLSE's, the gap is 0.33 dB, still
inside 0.5 dB. At 3e-4 the gap is 0.16 dB, and at 1e-3 it is about 0.4 dB, with the
MLSE crossing extrapolated to 8.8 dB, just below the measured range. Note that the
float MLSE is not a strict bound. It uses fixed ideal levels, while the model adapts its
levels to what its power-of-two equalizer delivers, and at 11.5 dB the model is slightly
ahead.

Asymmetry sweeps
----------------

The channel generator changes the mark length by the asymmetry, half on each edge, in
steps of 1/8 bit (one point of its grid on each side), so the sweep uses multiples of
0.125 bit. Each point is one stream of 200,000 bits at 11 dB with seed 11, run with the
level adaptation on (``THRESHOLD`` 32) and with ``LEVEL_FREEZE`` held, which keeps the
initial levels. The threshold column is the bit-true threshold detector on the same
stream and the MLSE column the float MLSE with its fixed ideal levels. 179,395 bits are
counted per point.

.. code-block:: sh

   PYTHONPATH=dv/model python3 dv/model/accuracy.py sweep --row DVD8 --snr 11 --bits 200000
   PYTHONPATH=dv/model python3 dv/model/accuracy.py sweep --row BD4 --snr 11 --bits 200000

.. list-table:: PR(a,b,b,a), DVD8 at 11 dB, error rate (errors)
   :header-rows: 1

   * - Asymmetry (bits)
     - Viterbi, levels adapt
     - Viterbi, levels frozen
     - Threshold detector
     - Float MLSE
   * - -0.375
     - 1.73e-4 (31)
     - 5.15e-3 (924)
     - 3.90e-2
     - 3.57e-3 (641)
   * - -0.25
     - 1.17e-4 (21)
     - 1.66e-3 (297)
     - 3.25e-2
     - 1.08e-3 (194)
   * - -0.125
     - 9.48e-5 (17)
     - 4.01e-4 (72)
     - 2.90e-2
     - 2.56e-4 (46)
   * - 0
     - 8.36e-5 (15)
     - 1.95e-4 (35)
     - 2.79e-2
     - 7.80e-5 (14)
   * - +0.125
     - 1.39e-4 (25)
     - 5.02e-4 (90)
     - 2.98e-2
     - 2.56e-4 (46)
   * - +0.25
     - 1.39e-4 (25)
     - 1.72e-3 (308)
     - 3.32e-2
     - 1.00e-3 (180)
   * - +0.375
     - 3.01e-4 (54)
     - 5.54e-3 (993)
     - 4.02e-2
     - 3.87e-3 (695)

.. list-table:: PR(a,b,a), BD4 at 11 dB, error rate (errors)
   :header-rows: 1

   * - Asymmetry (bits)
     - Viterbi, levels adapt
     - Viterbi, levels frozen
     - Threshold detector
     - Float MLSE
   * - -0.375
     - 1.84e-4 (33)
     - 3.75e-3 (672)
     - 3.01e-2
     - 2.51e-3 (450)
   * - -0.25
     - 1.23e-4 (22)
     - 9.76e-4 (175)
     - 2.31e-2
     - 5.57e-4 (100)
   * - -0.125
     - 5.02e-5 (9)
     - 2.01e-4 (36)
     - 1.97e-2
     - 7.80e-5 (14)
   * - 0
     - 4.46e-5 (8)
     - 8.92e-5 (16)
     - 1.90e-2
     - 4.46e-5 (8)
   * - +0.125
     - 4.46e-5 (8)
     - 2.06e-4 (37)
     - 1.99e-2
     - 1.17e-4 (21)
   * - +0.25
     - 7.25e-5 (13)
     - 9.36e-4 (168)
     - 2.35e-2
     - 5.30e-4 (95)
   * - +0.375
     - 2.01e-4 (36)
     - 3.23e-3 (580)
     - 3.06e-2
     - 2.30e-3 (413)

On both targets the adaptive levels keep the error rate within a factor of four to five
of the symmetric channel up to 3/8 bit of asymmetry, while frozen levels lose a factor of
28 (DVD8) to 36 (BD4), and the threshold detector stays two orders of magnitude behind.
The float MLSE, with its fixed levels, degrades like the frozen model. Points with fewer
than 100 errors carry the wide intervals that their counts imply (for example 8 errors in
179,395 bits is 1.9e-5 to 8.8e-5).

Closed timing loop
------------------

With the timing loop closed (``--loop closed``, 0.2 % frequency offset, channel phase
0.3, the rows' mode tables) the same chain only works from 16 dB, 5 dB above the point
where the Viterbi detector reaches 1e-4. One stream of 200,000 bits per point, seed 11:

.. code-block:: sh

   PYTHONPATH=dv/model python3 dv/model/accuracy.py curve --loop closed --row DVD8 \
       --snr 13 14 15 16 --bits 200000 --max-bits 200000

.. list-table:: Closed loop, lock events and Viterbi error rate after bit 20,000
   :header-rows: 1

   * - SNR (dB)
     - DVD8: locks, losses
     - DVD8: Viterbi
     - BD4: locks, losses
     - BD4: Viterbi
   * - 13
     - 4, 4
     - not aligned
     - 0, 0
     - not aligned
   * - 14
     - 8, 8
     - not aligned
     - 1, 0
     - not aligned
   * - 15
     - 6, 5
     - not aligned
     - 1, 0
     - not aligned
   * - 16
     - 1, 0
     - 0 in 179,396
     - 1, 0
     - 0 in 179,395

"Not aligned" means the output does not keep one offset to the truth after bit 20,000,
so no error rate can be given. On DVD8 at 15 dB the loss-of-lock monitors drop TRACK five
times in the first 51,000 bits and the output slips by 127 bits before it settles. On
BD4 at 14 dB the loop enters TRACK once, at bit 58,264, and never leaves it, while its
threshold decisions match the truth only about 53 % of the time in every window of 4,000
bits, so bits would leave in TRACK without an erasure. At 15 dB BD4 also enters TRACK once
and stays, and its output is not aligned either, which we did not look into further. Lock acquisition and
loss belong to the timing loop, and the table shows that its settings decide where the
read channel fails, long before the detector does.

Top level with the Viterbi detector
-----------------------------------

``accuracy.ViterbiTop`` is now the top model itself (:doc:`model`), which carries the
asymmetry unit, the defect detector, the equalizer, the Viterbi detector and the detector
select. The top model stops with an error when a threshold copy meets no Viterbi word of
the same index at the select. The figures below were measured with an earlier stand-in
whose asymmetry unit passed words unchanged and in which nothing froze the adaptation,
and they have not been rerun on the full top model.

The lock streams of the archive row were run for one million bits with each detector
selected, with the same seed as ``make targets``:

.. code-block:: sh

   PYTHONPATH=dv/model python3 dv/model/accuracy.py lock --row ARC --scenario lock \
       --seed 30 --bits 1000000
   PYTHONPATH=dv/model python3 dv/model/accuracy.py lock --row ARC --scenario lock_slow \
       --seed 30 --bits 1000000

.. list-table:: ARC lock streams on the model, 1,000,000 bits, seed 30, 26 dB
   :header-rows: 1

   * - Stream
     - Detector
     - Bits to lock
     - Slips
     - Unflagged bit errors
   * - +2 %
     - threshold
     - 2,124
     - 0
     - 2
   * - +2 %
     - Viterbi
     - 2,124
     - 0
     - 0
   * - -2 %
     - threshold
     - 726
     - 0
     - 2
   * - -2 %
     - Viterbi
     - 726
     - 0
     - 0

The two unflagged errors of each stream go away with the Viterbi detector. These are
model figures. The RTL top level does not carry the new units yet, so no stream with the
Viterbi detector has run on it.

CI subset
---------

``dv/model/tests/test_detectors.py`` runs in ``make model`` in about 40 s of CPU time.
It checks the unit pages' worked examples and tables (initial levels, the merged-branch
counts, the quantizer, the identity filter), decoding of clean targets, level tracking
and freeze, the switch at the sample of bit B, the spread bound on full-scale random
samples, that both detectors give the bits of one index to the detector select and meet
there in one clock in the top model, both models against their unit generators on every
unit case, and the accuracy target at CI size: on 100,000 DVD8 bits with seed 21, the
model's error rate at 10.5 dB must not exceed the float MLSE's at 10.0 dB.

The full curve took about 13 minutes and each sweep about 12 minutes here, on a shared
machine, so they belong in ``make targets``.
