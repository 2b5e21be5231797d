Datapath specification
======================

Stanwood-PRML runs on one 80 MHz clock and processes four samples per clock. The
front end works at the ADC rate divided by the decimation D. The interpolator turns
that stream into samples at bit instants and packs them into dense words of four. From
there on every stage advances only when a valid word arrives, so each latency below is
a number of words plus a number of clocks. The bit-true model in ``dv/model`` follows
this page and the unit pages it links, and the RTL is held to the model bit for bit.

The word formats are the packed structures of ``rtl/pkg/sw_pkg.sv``. Lane 0 is always
the oldest sample or the first bit. The two words in front of the bit domain are listed
below, MSB first.

.. list-table::
   :header-rows: 1

   * - Word
     - Field
     - Meaning
   * - ``sample_word_t``
     - ``valid``, ``sample[4]``, ``fresh[4]``
     - four samples at the decimated rate. A fresh lane was computed by the FIR from its
       zero history after a restart (:doc:`units/front_end`, Working copies and restarts).
   * - ``bit_word_t``
     - ``valid``, ``index``, ``sample[4]``, ``fresh[4]``, ``defect[4]``, ``tag``
     - four samples at bit instants. A fresh lane was interpolated from a fresh sample or
       from the interpolator's zero history after a reset (:doc:`units/interp`,
       Interpolation). ``defect`` is always zero here, and ``tag`` marks bit B of a
       frame-boundary switch.

The fresh lanes exist for the defect detector, which does not judge a word built from zero
history (:doc:`units/defect`, Word test). The asymmetry unit passes them on unchanged, the
equalizer sends its words with no fresh lane, and no other unit reads them.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - ADC code
     - 8-bit offset binary, signed value ``code - 128``
   * - Sample (``sample_t``)
     - 10-bit two's complement. One ADC LSB at unity gain is 4 sample LSBs.
   * - Bit index (``bit_index_t``)
     - 16-bit unsigned channel-bit count from the datapath reset, compared modulo
       2^16. ``a`` is ahead of ``b`` when ``(a - b) mod 2^16`` is below 2^15.
   * - NCO time t and period T
     - t is 25-bit two's complement and T 24-bit unsigned, both in input samples with
       19 fraction bits. T is samples per bit, the inverse of the step r in the table
       below.
   * - Fractional delay mu
     - 10-bit unsigned fraction of one sample, the fraction of an instant's time
       truncated to 10 bits.
   * - Relative frequency (``nco_ctrl_t.freq``)
     - 21-bit two's complement in units of 2^-24, so full scale is about 6.25 %.

Every right shift of a signed value in this design is arithmetic. A shift written as
"rounded" adds half an LSB of the result before shifting (round half up). Every
saturation clamps to the most negative or most positive value of the destination width.

Supported formats and rates
---------------------------

The channel rate, the decimation and the nominal step of each supported row are given
below. Software picks the largest D that keeps the nominal step at or below 0.94. The
lock target is measured at every row by ``make targets``, and CI runs the rows named in
:doc:`test_plan`.

====  =======  ===========  =  =======  ======  ============
Row   Format   Rate (Mb/s)  D  Step r   (d, k)  Frame (bits)
====  =======  ===========  =  =======  ======  ============
CD1   CD 1x    4.3218       8  0.10804  2, 10   588
CD8   CD 8x    34.574       8  0.86436  2, 10   588
CD24  CD 24x   103.72       2  0.64827  2, 10   588
DVD1  DVD 1x   26.16        8  0.65400  2, 10   1488
DVD4  DVD 4x   104.64       2  0.65400  2, 10   1488
DVD8  DVD 8x   209.28       1  0.65400  2, 10   1488
BD1   BD 1x    66.0         4  0.82500  1, 7    1932
BD2   BD 2x    132.0        2  0.82500  1, 7    1932
BD4   BD 4x    264.0        1  0.82500  1, 7    1932
ARC   Archive  300.0        1  0.93750  1, 7    1932
====  =======  ===========  =  =======  ======  ============

The mode field holds the nominal period, ``round(2^19 / r)``. CD and DVD use PR(a,b,b,a)
and BD and the archive format use PR(a,b,a), although the target is a per-mode field.

Bit index and valid gating
--------------------------

The NCO counts every bit instant it produces from the datapath reset, and the compactor
stamps each output word with the index of its lane 0. Every later unit carries that index
with the data, so defect intervals, erasures and the mode-switch boundary share it. A
clock with ``valid`` low is a bubble. It advances no state in any unit after the
compactor, and it is passed on as a bubble. The other fields of a word whose ``valid`` is
low carry no meaning, so every unit qualifies them with ``valid`` and none may rely on
them being zero.

Detector paths
--------------

The bit word from the interpolator feeds the defect detector directly and the asymmetry
unit, which sends out two words in step: the baseline-corrected word (``bit_word_t``) for
the adaptive equalizer, and the limited word (the limit equalizer's output or its bypass)
for the threshold detector. The threshold detector's undelayed decision word
(``decision_word_t``) carries the raw and corrected bits, their samples and the
zero-crossing value ahead of each bit, already selected by target (:doc:`units/detect`,
Zero crossings). It drives the timing loop, the baseline loop, the lock-quality check and
the equalizer's reference, and none of them forms a crossing of its own. Its delayed copy
and the Viterbi detector's output reach the detector select in the same clock for the same
word, because the equalizer and the Viterbi detector together take exactly as long as the
threshold delay line (``VIT_PATH_WORDS`` and ``VIT_PATH_CLOCKS`` in ``sw_pkg``). The
equalized word is a ``bit_word_t`` whose samples are PR-shaped, in the same units as the
Viterbi levels.

The select takes, per lane, the bits of the detector that the working copy names
(``DETECTOR``), and the index, erasures and switch tag of the threshold copy. At a
frame-boundary switch the lanes from bit B on use the new entry's detector. The defect
detector then adds its erasures, and the result is the framer's input word.

The lock-quality check (:doc:`units/lqc`) sits beside the framer's input. It reads the
framer's input word, one residual word per decision word from the timing loop
(``timing_residual_t``) and the LMS error words of the equalizer
(``detector_error_t``), delayed to meet the input word. It sends one verdict per window
to the back of the framer, which erases the bits of a failed window while they are still
in the 72-word delay line, and re-init requests (``adapt_reinit_t``) to the baseline
loop, the equalizer and the Viterbi detector.

The quality monitor taps the datapath without holding it. Every tap is wired straight to
it, so a word, a phase error from the timing loop or a margin from the Viterbi detector
reaches the monitor in the clock in which its unit drives it: the ADC word, the front
end's sample word, the bit word, the equalized word, the framer's input word, and the
defect-start, lock-loss and slip events.

Channel bits and transitions
----------------------------

The detectors decide NRZ levels. Disc sync patterns and the data handed to the drive's
demodulator are defined by transitions, so the framer converts each decided level to a
transition, ``t[n] = b[n] xor b[n-1]``, before sync matching. A transition is erased when
either of its two levels is erased. The first bit after a datapath reset uses
``b[-1] = 0`` and is erased. Sync patterns in the mode tables and the AXI data are
transitions (1 is a mark edge).

Erasure rule
------------

The erasure rule flags every bit that may be wrong for a reason other than the
detector's own noise. Isolated noise errors at the detector's error rate leave unflagged
for the ECC to correct (:doc:`interface`, Erasures and frame errors). A bit carries an
erasure flag when any of the following holds:

- the timing loop was not in TRACK when the word holding it left the threshold detector;
- it lies inside a defect interval or its guards;
- it was filled by the framer after a slip;
- the framer is not framed, or has framed but not yet found a sync at the flywheel
  position (:doc:`units/framer`, Confirmation);
- the lock-quality check failed or skipped its window, saw a residual burst in it or in the
  three words after it, or has not yet seen
  ``SETTLE_WINDOWS`` judged windows pass since the loop entered TRACK, lost lock, was
  re-initialized or was reset (:doc:`units/lqc`).

A frame closed by a missed sync in a tracking word, by a slip or by a loss of frame lock
carries ``frame_error`` on its last word, and the drive's ECC treats the whole frame as
erased. The first word after a loss (FIFO overflow, soft reset, command switch) carries
the discontinuity flag instead, and the ECC treats a frame cut by the loss as erased too.

Mode switching
--------------

Each unit holds a working copy of its mode fields. Working copies load only at these
events:

.. list-table::
   :header-rows: 1

   * - Event
     - Source of the copy
     - When
   * - End of ``rst_ni`` or of ``CTRL.DP_RESET``
     - active entry
     - the first clock after release, in every unit at once
   * - Command switch
     - pending entry
     - in every unit in the same clock, and acquisition restarts
   * - Frame-boundary switch
     - pending entry
     - as the tagged word passes, exactly at bit B where stated below

A frame-boundary switch proceeds as follows. The registers arm it, and it waits while the
framer is not framed. The framer then picks the boundary B, the start index of a coming
frame, adding whole frame lengths to its prediction until ``(B - nco_index) mod 2^16`` is
at least ``SWITCH_LEAD_BITS``, the lead that the front end and the request path need. It sends B and the new mode to the interpolator. The NCO makes
the gap from bit B-1 to bit B ``T_old x (1 - phi_old) + T_new x phi_new``, where phi is
the target's sampling position in the bit cell (1/2 for PR(a,b,a), 0 for PR(a,b,b,a)),
and every later gap is T_new. The compactor tags the word holding B with the lane of
B. The RLL corrector, the Viterbi level table, the framer and the output packer switch
exactly at bit B. The other bit-domain units switch for the whole tagged word. The switch
completes when the tag leaves the framer, which raises ``switch_done``.

The timing loop keeps its integrator as a relative frequency, so the rate change at B
needs no rescaling of the integrator or of its HOLD copy. A change of PR target alone
moves the phase by half a period, forwards from PR(a,b,a) to PR(a,b,b,a) and back the
other way, so a round trip returns to the start. The timing loop ignores phase errors in
the tagged word.

A soft reset before the front end has passed B cancels the switch and the registers
report it as aborted. A soft reset after that point completes the switch and reports it
as done, because the media is already in the new format. On release every working copy
loads from the active entry.

Latency table
-------------

Each row is measured from a word entering the unit to the same data leaving it. A word
latency of n means that the output for input word k appears c clocks after the clock in
which input word k + n arrived. The unit pages give the exact rules.

=====  ======  ================================================================================
Words  Clocks  Unit or path
=====  ======  ================================================================================
0      6       Front end, ADC word to sample word (at D > 1 from the last ADC word of the
               sample word)
1      5       Interpolator, sample word to its bits on the bit word (plus compaction)
2      2       Threshold detector, bit word to the decision word of the timing loop
1      2       Asymmetry and limit equalizer, bit word to the corrected and limited words
3      6       Baseline loop closed through the threshold detector, bit word to the first bit
               word corrected with its step (the decision word is registered at the
               asymmetry unit's input)
14     6       Threshold detector and delay line, limited word to the detector select
0      4       Adaptive equalizer, corrected word to the equalized word
14     2       Viterbi detector, equalized word to the detector select
0      1       Detector select and erasure marking, to the framer input
0      2       Timing loop, decision word to ``nco_ctrl_o`` and ``residual_o``
12     7       Timing loop, decision word with a loss or no-progress verdict to the outputs
               of the word it acts with (the first decision word that arrives 5 clocks
               after decision word k + 12 or later)
12     5       Timing loop, decision word to its kind on ``word_kind_o``, which the framer
               takes with the same word at its input
4      11      Timing loop closed through the kick path, bit instant to the first moved instant
3      14      Timing loop closed through the frequency path
0      4       Lock-quality check, closing word at the framer input to its re-init (no wait of
               its own, the defect marks are final at the framer input)
3      4       Lock-quality check, closing word at the framer input to its verdict, held for
               residual bursts in the next three words
0      4       Framer, input word to sync event
72     8       Framer and packer, input word to output word
0      1       Output FIFO, in to ``tvalid``
=====  ======  ================================================================================

At the top rate (3.84 bits per clock, about one word per clock) the kick path is about 16
clocks with one clock of compaction, or 61 bits, inside the 64-bit budget of the timing
loop.
