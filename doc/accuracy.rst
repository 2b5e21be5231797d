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
offset and a channel phase that puts the instants on the bit edges (DVD8, phase 0.62) or
bit centres (BD4, 0.31), the centre of the range where the threshold detector's error rate
is lowest with the recommended FIRs, which delay the stream by one sample. We open the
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
     - 7.83e-4 (281)
     - 5.21e-4 (187)
     - 5.58e-2
   * - 10.0
     - 358,790
     - 4.32e-4 (155)
     - 3.04e-4 (109)
     - 4.54e-2
   * - 10.5
     - 717,580
     - 1.94e-4 (139)
     - 1.80e-4 (129)
     - 3.62e-2
   * - 11.0
     - 1,255,765
     - 9.48e-5 (119)
     - 1.03e-4 (129)
     - 2.83e-2
   * - 11.5
     - 1,793,950
     - 4.35e-5 (78)
     - 5.18e-5 (93)
     - 2.19e-2

Interpolating log10 of the rate linearly in SNR, the model crosses 1e-4 at 10.96 dB and
the MLSE at 11.02 dB, so the model is 0.06 dB ahead and the target is met. Taking
the upper 95 % limit of the model's rate against the lower limit of the MLSE's, the model
is 0.22 dB behind, still inside 0.5 dB. The 1e-4 crossing lies between the 11.0 dB
point (119 and 129 errors in 1,255,765 bits) and the 10.5 dB point, so the rate
claimed there rests on counts of 100 or more. At 11.5 dB both detectors stop at 2,000,000
bits with fewer than 100 errors. Note that the float MLSE is not a strict bound. It uses
fixed ideal levels, while the model adapts its levels to what its power-of-two equalizer
delivers, and from 11 dB up the model is slightly ahead.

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
     - 2.40e-4 (43)
     - 3.46e-3 (621)
     - 3.82e-2
     - 3.52e-3 (632)
   * - -0.25
     - 1.39e-4 (25)
     - 1.10e-3 (198)
     - 3.23e-2
     - 1.03e-3 (184)
   * - -0.125
     - 1.00e-4 (18)
     - 3.40e-4 (61)
     - 2.88e-2
     - 2.12e-4 (38)
   * - 0
     - 8.36e-5 (15)
     - 1.45e-4 (26)
     - 2.78e-2
     - 8.36e-5 (15)
   * - +0.125
     - 1.00e-4 (18)
     - 3.62e-4 (65)
     - 2.95e-2
     - 2.06e-4 (37)
   * - +0.25
     - 1.00e-4 (18)
     - 1.45e-3 (261)
     - 3.34e-2
     - 1.00e-3 (180)
   * - +0.375
     - 1.62e-4 (29)
     - 4.26e-3 (765)
     - 3.93e-2
     - 3.76e-3 (675)

.. list-table:: PR(a,b,a), BD4 at 11 dB, loop open, error rate (errors)
   :header-rows: 1

   * - Asymmetry (bits)
     - Viterbi, levels adapt
     - Viterbi, levels frozen
     - Threshold detector
     - Float MLSE
   * - -0.375
     - 1.78e-4 (32)
     - 2.99e-3 (537)
     - 2.94e-2
     - 2.47e-3 (443)
   * - -0.25
     - 8.36e-5 (15)
     - 9.09e-4 (163)
     - 2.41e-2
     - 5.18e-4 (93)
   * - -0.125
     - 3.90e-5 (7)
     - 2.17e-4 (39)
     - 2.13e-2
     - 6.69e-5 (12)
   * - 0
     - 2.79e-5 (5)
     - 1.06e-4 (19)
     - 2.05e-2
     - 2.23e-5 (4)
   * - +0.125
     - 4.46e-5 (8)
     - 2.45e-4 (44)
     - 2.15e-2
     - 8.92e-5 (16)
   * - +0.25
     - 6.13e-5 (11)
     - 9.20e-4 (165)
     - 2.48e-2
     - 5.46e-4 (98)
   * - +0.375
     - 1.39e-4 (25)
     - 2.88e-3 (516)
     - 2.99e-2
     - 2.36e-3 (423)

Up to 3/8 bit of asymmetry the adaptive levels keep the error rate within a factor of
three (DVD8) to six (BD4) of the symmetric channel, while the float MLSE with its fixed
levels loses a factor of about 45 (DVD8) to 110 (BD4), and the Viterbi detector with
frozen levels degrades much like it. The threshold detector stays more than two orders of
magnitude behind the Viterbi detector everywhere. Points with fewer than 100 errors carry
the wide intervals that their counts imply (for example 5 errors in 179,395 bits is
9.1e-6 to 6.5e-5).

Closed timing loop
------------------

The closed-loop table and the archive lock streams below were measured before the
recommended identity FIR moved from tap 0 to tap 1 (one sample of delay, shared with the
low-pass), and they have not been run again since. The open-loop figures above were.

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
