Asymmetry unit and limit equalizer
==================================

Recordable discs write marks that come out longer or shorter than the spaces between
them, and the read signal then carries a DC offset that moves with the data. The
asymmetry unit removes that offset with a baseline loop. It subtracts a baseline from
every sample and moves the baseline with two terms taken from the corrected decisions: the
running digital sum, so that the detected stream stays DC-free, and the signal's value at
each zero crossing, which shows an offset even where it flips no decision. It then sends the corrected word to
the adaptive equalizer, and a second copy through the limit equalizer to the threshold
detector. When the lock-quality check finds the detector's mean error off, it sends a
re-init request, and the loop restarts from the mid-point of the defect detector's
envelopes with a faster gain for a programmed number of words. The limit equalizer is the
boost filter used for BD: its neighbouring taps see
the sample clipped to a programmed level, so short marks get their boost without lifting
the noise of long marks. It suits d = 1 codes and can be bypassed per mode.

The unit is ``sw_asym`` in ``rtl/asym`` with the file list ``rtl/asym/sw_asym.f``. Its
submodules are ``sw_asym_baseline`` (the loop), ``sw_asym_reinit`` (the pending re-init
request) and ``sw_asym_limit`` (the limit equalizer and the word alignment).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - 80 MHz clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``soft_rst_i``
     - in
     - 1
     - datapath soft reset (``CTRL.DP_RESET``), synchronous, level
   * - ``mode_ctrl_i``
     - in
     - ``mode_ctrl_t``
     - ``load_active`` and ``switch_now`` are used
   * - ``cfg_active_i``
     - in
     - ``mode_cfg_t``
     - active mode entry, fields ``asym`` and ``detect.limit_eq_bypass``
   * - ``cfg_pending_i``
     - in
     - ``mode_cfg_t``
     - pending mode entry, the same fields
   * - ``adapt_ctrl_i``
     - in
     - ``adapt_ctrl_t``
     - software freeze bits, ``baseline`` is used
   * - ``defect_i``
     - in
     - ``defect_state_t``
     - defect state, ``freeze`` is used
   * - ``lock_state_i``
     - in
     - ``lock_state_e``
     - state of the timing loop's lock state machine, as the timing loop drives it
   * - ``bit_word_i``
     - in
     - ``bit_word_t``
     - bit word from the interpolator
   * - ``decision_i``
     - in
     - ``decision_word_t``
     - undelayed decision word of the threshold detector, ``valid``, ``index``, ``bits``
       and ``crossing`` are used
   * - ``reinit_i``
     - in
     - ``adapt_reinit_t``
     - re-init request, ``valid``, ``baseline`` and ``index`` are used
   * - ``envelope_mid_i``
     - in
     - ``sample_t``
     - envelope mid-point from the defect detector (``envelope_mid_o``)
   * - ``corrected_o``
     - out
     - ``bit_word_t``
     - baseline-corrected word, to the adaptive equalizer
   * - ``limited_o``
     - out
     - ``bit_word_t``
     - limit-equalized word or its bypass, to the threshold detector
   * - ``baseline_o``
     - out
     - ``sample_t``
     - baseline subtracted in this clock, for the quality monitor

The loop uses ``bits``, the decisions after RLL correction. ``corrected`` in the decision
word is the mask of flipped bits and is not used here.

Fields
------

.. list-table::
   :header-rows: 1

   * - Field
     - Word and bits
     - Format
     - Meaning
   * - ``BASELINE_SHIFT``
     - ``ASYM_CTRL`` [4:0]
     - unsigned, 0 or 8 to 31 (clamped)
     - loop gain 2^-s, 0 turns the loop off, 17 to 31 act as 16
   * - ``CROSS_SHIFT``
     - ``ASYM_CTRL`` [12:8]
     - unsigned, 6 to 8 (clamped)
     - gain 2^-c of the crossing term, 0 turns the term off
   * - ``LIMIT_LEVEL``
     - ``ASYM_CTRL`` [25:16]
     - unsigned sample units, 0 to 1023
     - clip level L of the boost taps
   * - ``BOOST``
     - ``LIMIT_EQ`` [9:0]
     - two's complement, 9 fraction bits
     - boost K = ``BOOST`` / 512, -1 to 511/512, 0 passes the sample unchanged
   * - ``LIMIT_EQ_BYPASS``
     - ``DETECT_CTRL`` [4]
     - 1 bit
     - 1 sends the corrected word to the threshold detector unchanged
   * - ``BASELINE_ACQ_SHIFT``
     - ``ASYM_ACQ`` [4:0] (mode word 51)
     - unsigned, 0 to 31
     - digital-sum gain during the acquisition phase after a re-init, in place of
       ``BASELINE_SHIFT``, with the same meaning of 0 and of 17 to 31
   * - ``BASELINE_ACQ_WORDS``
     - ``ASYM_ACQ`` [15:8]
     - unsigned, 0 to 255
     - decision words in the acquisition phase, 0 for no acquisition phase

The registers clamp both shifts at write (:doc:`../interface`, Safe settings), so the
unit never sees ``BASELINE_SHIFT`` 1 to 7 or ``CROSS_SHIFT`` outside 6 to 8 at the top
level. The unit itself takes every 5-bit value as stated here, and its own testbench and
proofs use the full range. With both shifts 0 and ``BOOST`` = 0 both outputs equal the
input word, delayed.

Baseline loop
-------------

The loop keeps an accumulator A, a 26-bit two's complement value with 16 fraction bits
in sample units. The baseline is its integer part, ``b = A >>> 16``, a 10-bit sample.
A is 0 after ``rst_ni`` and after a soft reset. The unit registers every decision word
at its input, together with ``lock_state_i`` and the freeze (``adapt_ctrl_i.baseline`` or
``defect_i.freeze``) of the clock in which the word arrives, and the loop takes the word
in the next clock. We call that the word's step clock. In every clock, with s the
working copy's ``BASELINE_SHIFT`` (``BASELINE_ACQ_SHIFT`` during an acquisition phase,
see `Baseline re-init`_) and c its ``CROSS_SHIFT``, both of this clock:

1. when s and c are both 0, or ``BASELINE_SHIFT`` and c are both 0, A becomes 0;
2. otherwise, when this is the step clock of a valid decision word and the freeze of the
   word's arrival clock was low, A takes one step;
3. otherwise A keeps its value.

Outside a re-init these are the plain rules with s = ``BASELINE_SHIFT``.

A step adds two terms. The digital-sum term is the imbalance of the word's four corrected
bits, each counting +1 for a one and -1 for a zero. The crossing term is the sum of the
zero-crossing values of the word's transitions, taken as the timing loop's phase detector
takes them (:doc:`timing_loop`, Phase detector), but without the sign of the direction::

    q  = sum over lanes of (2 * bits[i] - 1)                (-4 to +4)
    x  = sum of z over the transitions of the word          (12-bit, -2048 to 2044)
    A' = sat26(A + [s != 0] * [!freq] * q * 2^(16 - min(s, 16))
                 + [c != 0] * [track] * x * 2^(16 - min(c, 16)))

``track`` is high when ``lock_state_i`` is TRACK and ``freq`` is high when it is FREQ_ACQ,
both in the clock in which the decision word arrives, as registered with it. Before the timing loop has locked
the samples next to a transition are not at the crossing, so their sum is not an offset,
and the crossing term waits for TRACK. The digital-sum term runs in every state except
FREQ_ACQ. In FREQ_ACQ the decisions are taken at the wrong rate, so their imbalance says
little about the offset, and a baseline that moves with it changes the run lengths that
stage 1 of the frequency detector counts (:doc:`timing_loop`, Stage-1 frequency detector)
and can delay frequency lock. A decision word in FREQ_ACQ therefore takes no step,
and the digital-sum term starts with the first word in PHASE_ACQ. It also steps in HOLD
and HOLD_EXPIRED when no freeze stops the loop, as in PHASE_ACQ and TRACK.

There is a transition into lane i when ``bits[i]`` differs from the bit before it. For
lane 0 that is lane 3 of the previous valid decision word, and the transition into lane 0
counts only when such a word has arrived since ``rst_ni`` or the last soft reset. Every
valid decision word records its lane-3 bit for the next one, also when the loop is frozen,
off or outside TRACK. The z of a transition into lane i is ``crossing[i]`` of the decision
word, which the threshold detector has already taken on the target of the entry that the
word belongs to (:doc:`detect`, Zero crossings), so the timing loop's phase detector sees
the same value. The timing loop's blank words play no part here. Note that the unit's own
working copy changes at a frame-boundary switch when the tagged bit word arrives, about
three decision words ahead of the tagged decision word. The crossings of those words still
follow the old target, while their step already uses the new shifts. The sum is formed
wide enough that it never wraps, and ``sat26`` clamps it to -2^25 and 2^25 - 1, so the
baseline stays within -512 to 511.

For example, with s = 4 and bits 1101, q = 2 and the digital-sum term adds 8192, an
eighth of a sample LSB. With c = 6, PR(a,b,b,a), the previous lane-3 bit 0, bits 1100
and samples (9, 60, 3, -70), which are also the crossings on this target, the transitions
are into lane 0 (z = 9) and lane 2 (z = 3), so x = 12 and the crossing term adds 12 * 1024, 0.19 sample units. An offset that pushes
the samples up gives more ones than zeros and positive crossing values, A grows, and the
subtraction below pulls the samples down again.

The two terms answer different faults. At the right timing phase the crossing values of
rising and falling transitions carry opposite timing errors and the same offset, so their
sum measures the offset alone. A DC step inside the eye flips no decision and leaves the
digital sum where it was, but it shows at every transition. The digital-sum term keeps
the decided stream DC-free over long stretches. Marks longer than the spaces move the
crossings, and the crossing term then moves the slicing level to the crossing level,
which is where the threshold detector should slice such a signal.

Every valid bit word is corrected with the baseline as it is at the start of the clock in
which the word arrives, and clamped::

    y[n] = sat10(x[n] - b)                                  (11-bit difference)

``baseline_o`` shows b.

Loop latency and settling
~~~~~~~~~~~~~~~~~~~~~~~~~

A decision word that arrives in clock d steps A in clock d + 1 and changes it at the
end of that clock, so a bit word arriving in clock d + 2 or later is corrected with it.
The decision word of bit word k arrives 3 words plus 4 clocks after the bit word (1 word
plus 2 clocks here, 2 words plus 2 clocks in the threshold detector), so the loop latency
is 3 words plus 6 clocks. Both terms are formed in the step clock, so the crossing term
adds no latency of its own.

The input register is there for timing. The decision word leaves the threshold detector
late in its clock, and the imbalance count, the crossing sum, the shifts, the three-way
sum and the saturation behind it do not fit in the rest of the period. From the register
they have the whole period.

The digital-sum term moves the baseline by at most 4 * 2^-s sample units per word, and it
sees an offset only through the decisions that the offset flips. It settles fastest where
many samples lie near zero, as at the transitions of a PR(a,b,b,a) signal, and an offset
smaller than the eye opening of a clean signal may remain. It also follows the running
digital sum of the data itself, by 2^-s sample units per bit, so a code whose digital sum
swings by 8 bits moves the baseline by 2 sample units at s = 2. The crossing term sees an
offset at every transition whether or not it flips a decision. An offset of D sample units
adds about N * D * 2^-c per word, with N transitions in the word, so the offset decays
with a time constant of about 2^c / N words. The crossing values also carry the timing
error. Rising and falling transitions carry it with opposite signs, so it cancels at a
steady phase, but not while the timing loop is still pulling in.

For example, a step of 40 sample units (10 ADC LSBs) needs at least 2,560 words
(10,240 bits) through the digital-sum term alone at s = 8. With c = 7 added, the model
takes half of the step within 388 bits on BD4 and 454 on DVD8, and the baseline stays
within 4 sample units of the step from 1,219 and 1,379 bits after it (the DC-step streams
of seeds 74 and 80 in the next section). On ARC (seed 77) the step breaks lock before the
term has taken it. The loss re-init restarts the baseline at 35 units, the term waits for
TRACK, and TRACK returns 1,616 bits after the step. The unit test
``asym_dc_step`` drives the unit alone at s = 2 with a DC-free d = 1 stream of amplitude
200 shaped by PR(1,3,3,1), and there the baseline stays within 4 sample units (one ADC LSB)
of the step from 2,000 bits after it. In the full channel s = 2 is not safe, as the next
section shows.

Choosing the shifts
~~~~~~~~~~~~~~~~~~~

We set ``BASELINE_SHIFT`` to 8 and ``CROSS_SHIFT`` to 7. Shifts s from 1 to 7 are unsafe
with or without the crossing term, as the figures with c = 0 below show, and s = 0 leaves
the crossing term alone, which is safe. The crossing shift trades the speed of the step
response against baseline noise. Below 6 the baseline noise alone breaks the band of 4
units on nearly every stream (up to 16.6 units at c = 4). Above 7 a DC step of 40 sample
units is taken too slowly to hold lock. With c = 0 the digital-sum term never takes such a
step, so c = 0 is unsafe wherever the signal can carry one, and an archive disc can.

The registers clamp s from 1 to 7 to 8 and c to the range 6 to 8. A value is unsafe when
the loop alone can move the baseline by more than the decisions stand and the check does
not see it. The time constant of the crossing term is about 2^c / N words against a loop
latency of 3 words plus 6 clocks, so small shifts ring. Below 6 the loop's own noise
leaves the baseline outside the band of 4 sample units on nearly every stream (4 of 80 mark
streams meet the targets at c = 5, with up to 11.5 units). That offset stays under the
recommended ``MEAN_LIMIT`` of 16, so the check lets it pass while it costs margin at the
operating point. Above 8 the term takes the step too slowly, and the baseline is still
17 to 36 units off at the end of the lock target. We measured the DC-step streams at
s = 8 (seeds 77, 74 and 80 on ARC, BD4 and DVD8) with ``sweep_field.py --field
asym__cross_shift`` on the model with the register clamp bypassed, because through the
registers every c outside 6 to 8 is stored clamped:

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - c
     - ARC, baseline error (lock)
     - BD4, baseline error (lock)
     - DVD8, baseline error (lock)
   * - 1
     - 40 (never)
     - 389 (never)
     - 40 (never)
   * - 2
     - 40 (never)
     - 155 (never)
     - 29.5 (448)
   * - 3
     - 25.5 (1,032)
     - 25.3 (424)
     - 13.5 (448)
   * - 4
     - 11.5 (1,032)
     - not run
     - 9.5 (448)
   * - 5
     - 7.5 (1,032)
     - not run
     - 6.5 (448)
   * - 8
     - 7.0 (11,076)
     - 4.9 (424)
     - 7.3 (448)
   * - 9
     - 17.2 (never)
     - not run
     - 17.1 (448)
   * - 10
     - 18.2 (never)
     - 24.0 (424)
     - 26.0 (448)
   * - 16
     - 18.4 (12,392)
     - 5.5 (12,341)
     - 7.8 (11,004)

No stream sent an unflagged wrong bit at any c, because the lock-quality check erased every
window in which the baseline was off by more than its mean limit. At c = 16 all three
streams lose lock at the step and relock at exactly the bit they do with c = 0, so there the
term has no part in taking the step. Note that a write of 0 stores 6. On 10 % short marks on DVD8 (seed 79) the baseline then
sits 6.5 units from its level, where c = 0 holds it within 0.5 units but leaves any DC step
in place.

Because the term waits for TRACK, it can neither delay nor speed up the timing loop's
first TRACK. The mark streams below lock at the same bit at every c as with c = 0, except
one archive stream at c = 7 (3,858 bits instead of 3,186), so the late locks are those of
c = 0. Without the gate, c = 7 locked 11 mark streams late (one never) but met every
target on more streams (59 mark and 34 DC-step streams against 45 and 31 below, measured
before the DVD rows took a sync tolerance of 0), because the term had settled the
baseline by 2,000 bits. It also let one DVD8 mark stream send 58
unflagged errors. With the gate the only unflagged errors on mark streams are the 2 each
of three archive streams, which c = 0 gives as well. Starting the term in PHASE_ACQ
instead does not bring the archive DC step back any sooner (the seed-77 stream returns to
TRACK at the same bit), and on DVD8 at 10.5 dB with the ideal phase it moved the baseline
by up to 19 units in PHASE_ACQ, against 1 unit with the gate.

The crossing shift was measured on the bit-true model with ``dv/model/sweep_field.py
--field asym__cross_shift`` on the top-level asymmetry streams of ``gen_case.py``
(scenarios ``asym_<stream>_shift8``, so s = 8). Each stream has 20,000 bits at 30 dB with
a 0.4 % frequency offset. Every mark is 0.125 bit longer or shorter than written, or a DC
step of 40 sample units is added at the middle bit. The limit equalizer is on (clip level
64, boost 64) or bypassed, on BD2, BD4, the archive row and DVD8, which gives 16 mark
streams and 8 DC-step streams per seed. We ran five seeds per stream at c = 0 and 4 to 9,
the DVD8 streams with their sync tolerance of 0.

We give mark asymmetry in bits, as the change in the length of every mark, split equally
between its two edges. The streams ask the channel generator for 0.1 bit, which it rounds
to one point of its 1/16-bit grid at each edge, so every mark changes by 0.125 bit in
all. The lock and silent-failure figures of the project are measured on symmetric marks
and on marks 0.125 bit long or short, and they are stated for that range only. No
closed-loop run has used more. The open-loop error rates up to 0.375 bit are on
:doc:`../accuracy` (Asymmetry sweeps).

A stream meets the targets when it locks within 4,000 bits, sends no unflagged bit in
error, carries no more DC than the transmitted bits (0.01 at most in the fraction of ones
of the NRZ level), and keeps its baseline within 4 sample units of its level from 2,000
bits after the start or the step.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - c
     - Long and short marks (80 streams)
     - DC step of 40 sample units (40 streams)
   * - 0
     - 70 meet every target, 8 lock late (up to 17,240 bits), 3 archive streams send
       2 unflagged errors each
     - none, erased from the loss of lock to the end with 40 units left, 7 send
       unflagged errors (348 on DVD8)
   * - 4
     - none, baseline swing up to 15.5 units
     - none, baseline up to 16.6 units off
   * - 5
     - 4, swing up to 11.5 units
     - 2, baseline up to 10.6 units off
   * - 6
     - 37, swing above 4 units on 43 (up to 10)
     - 25, baseline more than 4 units off on 15 (up to 14.2)
   * - 7
     - 45, swing above 4 units on 35 (up to 8.5)
     - 31, the 9 others on the archive row
   * - 8
     - 44, swing above 4 units on 36
     - 10, every archive stream loses lock at the step (one relocks with 16 unflagged
       errors), baseline 4.1 to 8.8 units off on 20 others
   * - 9
     - 39, swing above 4 units on 41
     - none, baseline up to 36 units off

At every c from 6 to 9 the mark streams send unflagged errors exactly where they do at
c = 0. Their misses of the baseline target come from the settling window. The
term starts at TRACK, which these streams reach between about 1,800 and 17,350 bits, and then
moves the baseline by about 13 units to the crossing level, so the baseline is still
moving at 2,000 bits. Measured from 2,000 bits after the first TRACK instead, 34 of the 35
mark streams that miss at c = 7 stay within 4 units. The 35th reaches TRACK at 17,350 bits.
We keep the target as it is and count these streams as misses.

With s = 0, the crossing term alone, c = 7 meets the targets on 43 mark and 31 DC-step
streams and c = 6 on 35 and 24. Without the digital-sum term no mark stream sends an
unflagged error, but 11 lock late instead of 8.

On the long streams the recommended shifts remove the silent failure of the digital-sum
term alone. The DC step over 200,000 bits on ARC (seed 77) and over 400,000 bits on DVD8
(seed 80), with the step at the middle bit and the limit equalizer bypassed, locks at
788 and 448 bits, keeps lock through the step, sends no unflagged error and keeps the
baseline within 3.6 and 3.5 units of the step. On BD4 over 200,000 bits with the limit
equalizer on (seed 74) the figures are 445 bits and 3.6 units. The first two are the
tests ``top_asym_dc_step_bypass_ARC_cross_long`` and
``top_asym_dc_step_bypass_DVD8_cross_long`` of ``make targets``.

Clean streams without asymmetry (scenarios ``asym_clean_limit`` and ``asym_clean_bypass``
at s = 8, 30 dB, 12 streams on the four rows) show no harm from the term at c = 7. Each
locks at the same bit as with c = 0 and meets every target, and the baseline stays within
3.5 units. On the lock streams of the requirements (scenario
``lock``, 2 % frequency offset, 0.5 % rate modulation, 26 dB, 60,000 bits) at s = 8,
c = 7 gives the same lock bit, slips and errors as c = 0 on CD8, DVD8, BD1, BD2, BD4 and
ARC (seed 30), and on ARC and BD4 with seed 31 and ARC with seed 32. BD4 with seed 30
locks at 7,108 bits in both cases.

With c = 0 the digital-sum term alone was measured at every shift from 0 to 16 on one seed
per stream. Below s = 8 the mark streams already send unflagged errors (3,859 on the
archive row at s = 1, 98 on BD2 at s = 3) or BD2 does not lock (s = 2), and a DC step leads
to unflagged errors within 40,000 bits at every shift from 1 to 7 (1,833 on the archive
row at s = 2, 3,657 on BD4 at s = 7). From 8 to 16 that seed of the mark streams met every
target, but no shift takes the DC step. The threshold decisions on the shifted signal
break lock within 330 (ARC), 580 (DVD8) and 1,250 bits (BD4), long before the loop has
moved, and the output stays erased until the timing loop reaches TRACK again with the
slicer still off. At s = 8 that happens on ARC at bit 199,353 with 275 unflagged errors
and on DVD8 at bit 306,821 with 33,141.

The archive row still fails with a DC step at the recommended shifts. In 9 of its 10
DC-step streams at c = 7 the channel misses a target. In 5 of them the step breaks lock
before the term has taken it, and the term then stops with the rest of the step still in
the signal. Three relock between 12,056 and 12,648 bits, one of them (seed 77) with 4
unflagged errors, and two stay erased to the end. The other 4 lock late before the step
or send 2 unflagged errors, as they do at c = 6. Removing so large a step stays with the
front-end offset under software control, which has not been tried with these streams.
These ten streams were measured with a restart from the single envelope mid-point and
without the pairing of mark and space violations in the timing loop, and have not been
repeated on the current design. There the seed-77 stream
(``top_asym_dc_step_bypass_ARC_cross``) loses lock at the step through the timing loop's
phase-error test, its loss re-init restarts the baseline at 35 units from the averaged
mid-point, and TRACK returns 1,616 bits after the step with no bit unflagged (see
`Tests`_).
Every figure in this section comes from the model. The top-level tests with these shifts
(``top_asym_*_cross``) and their results on the RTL are given under `Tests`_.

Baseline re-init
----------------

A re-init request (``reinit_i.valid`` with ``baseline`` set) restarts the loop from the
envelope mid-point M that the defect detector tracks. The request carries a bit index, and
the unit applies it to the first bit word it accepts whose lane-0 index i satisfies
sd(i, index) >= 0, sd being the 16-bit modulo difference read as a signed number. We call
that word the restart word W and its index i_W. The request is kept as follows:

- A request is taken at the end of the clock in which it arrives, so it can apply to a word
  of a later clock only.
- It stays pending until it is applied. A new request replaces a pending one: the pending
  ``baseline`` flag is ORed with the new one, and the index becomes the new index. A request
  that arrives in the clock of the restart word of the pending one is pending on its own
  afterwards.
- ``rst_ni``, a soft reset and ``switch_now`` clear a pending request, including one that
  arrives in that clock. ``load_active`` and a frame-boundary switch do not.

In the clock of W, when the working copy's ``BASELINE_SHIFT`` and ``CROSS_SHIFT`` are not
both 0:

- W is corrected with b = M, and ``baseline_o`` shows M;
- A is loaded with M * 2^16, and nothing else changes A in that clock (the decision word
  whose step clock it is belongs to an earlier bit word and takes no step, and a freeze
  does not hold the load back);
- the acquisition count R is loaded with ``BASELINE_ACQ_WORDS`` and the loop starts
  skipping.

M is the envelope mid-point averaged over about 64 words (``MID_AVERAGE_SHIFT`` 6). A
single mid-point of the defect detector's envelopes swings by tens of sample units with
the local run pattern (from -62 to +78 on the archive row at 30 dB with no offset), so a
restart from it can leave the baseline further off than before. Over 16 words the average
still spreads by 16.7 units (standard deviation) on the DC-free archive stream of seed 77,
and a restart 30 units off kept acquisition from reaching TRACK until the no-progress
timer restarted it. Over 64 words the spread is 9.5 units, and the average follows a DC
step within about 256 bits, which is before a step breaks lock. Longer averages lag the
step (256 words left the seed-77 restart at 8 units against a step of 40). The unit keeps
an 18-bit two's complement sum P, 0 after ``rst_ni`` and after a soft reset. Every valid
bit word adds ``envelope_mid_i`` of its clock, which is the mid-point after the bit word
two words earlier (see :doc:`defect`, Envelope mid-point), and subtracts ``P >>> 6``.
Then ``M = P >>> 6``, with the word's own mid-point already added. P cannot wrap,
because the mid-point is a 10-bit sample. When both shifts are 0 the request is used
up and changes nothing.

After a restart, decision words whose index lies before i_W (sd < 0) are skipped. They are
the decisions of bit words that were corrected with the old baseline, and they take no step
and do not count. The first decision word at or past i_W ends the skipping. Every decision
word that is not skipped counts, frozen or not, and decrements R while R is above 0. While
R is above 0, s is ``BASELINE_ACQ_SHIFT``. The crossing term keeps ``CROSS_SHIFT`` and its
TRACK gate. The acquisition phase therefore covers exactly the decision words with indices
i_W to i_W + 4 (N - 1), N being ``BASELINE_ACQ_WORDS``, and N = 0 gives no acquisition
phase. For example, with N = 20 and i_W = 0x0400, the decision words 0x0400 to 0x044C step
at the acquisition shift and 0x0450 is the first at ``BASELINE_SHIFT`` again.

``BASELINE_ACQ_SHIFT`` = 0 means what ``BASELINE_SHIFT`` = 0 means. The digital-sum term is
dropped during the phase, and with ``CROSS_SHIFT`` = 0 as well rule 1 holds A at 0 from the
clock after W to the end of the phase. A new restart during the phase starts it again. A
mode load or switch keeps R and the skipping, and the phase then uses the new entry's
fields.

Limit equalizer
---------------

The limit equalizer works on the corrected samples y in index order, across word
boundaries, with the fields of the word that holds each bit. Bit n is clipped to the
level L of its word::

    c[n] = min(max(y[n], -L), L)

The output adds the boosted difference of the clipped neighbours to the unclipped
sample, with K the boost of the word that holds bit n::

    s[n] = c[n-1] + c[n+1] - c[n-2] - c[n+2]                (12 bits)
    z[n] = sat10(y[n] + ((s[n] * K + 256) >>> 9))           (22-bit product, rounded)

The filter has the taps (-K, K, 1, K, -K), a high-frequency boost that lifts the short
runs of a d = 1 code. With ``LIMIT_EQ_BYPASS`` = 1 the word's output is y itself. The
clipped values of the bits before the first bit after ``rst_ni`` or a soft reset are 0.
Bubbles are not bits, so the neighbours of lane 3 are lanes 0 and 1 of the next valid
word.

For example, with L = 64 and K = 128 (0.25), the 2T pattern y = (-60, -60, 60, 60, -60)
gives for its middle bit s = -60 + 60 + 60 + 60 = 120 and z = 60 + 30 = 90, while the
middle of a long mark y = (150, 150, 150, 150, 150) gives s = 0 and z = 150. The response
is 1 at DC, 1 + 2K at a period of four bits (the 2T run of a d = 1 code) and 1 - 4K at
half the bit rate.

Output words
------------

.. list-table::
   :header-rows: 1

   * - Field
     - ``corrected_o``
     - ``limited_o``
   * - ``valid``, ``index``, ``defect``, ``tag``
     - from the bit word
     - from the bit word
   * - ``sample[i]``
     - y
     - z, or y when the word is bypassed

Timing and latency
------------------

Lanes 2 and 3 of word k need two bits of word k + 1, so the unit holds one word back.
When word k + 1 arrives in clock t, it is corrected and clipped at the end of t, and the
taps of word k that lie inside word k and the two bits before it are summed. In clock
t + 1 the taps on the first two bits of word k + 1 are added from the registered clips,
and the product, rounding and saturation are registered at the end of t + 1. Both outputs
carry word k in clock t + 2. The latency is 1 word plus 2 clocks. Bubbles advance
nothing, and both outputs are bubbles in every clock without a word.

Two details keep the bit word's input path short without changing a result. The
restart word is corrected with both baselines, the loop's and M, and the restart selects
after the subtraction and saturation, so the index compare of the re-init request runs
beside the subtraction rather than in front of it. The mid-point sum is kept in its
register as P - (P >>> 6), the part that survives the next word, so the arriving
mid-point passes a single adder before the restart correction.

Soft reset and mode switching
-----------------------------

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - ``rst_ni`` low or ``soft_rst_i`` high
     - A = 0, R = 0, no skipping and no re-init request pending, the held word, the
       registered decision word and the clipped history cleared, working copy 0, both
       outputs bubbles. The held word and a decision word that arrived in the clock before
       are dropped.
   * - ``load_active``
     - working copy from the active entry
   * - ``switch_now``
     - working copy from the pending entry
   * - valid word with ``tag.active``
     - working copy from the pending entry, used for this whole word

A bit word uses the working copy as it is in the clock in which the word arrives, or the
pending entry when the word carries ``tag.active``, for its clip level, boost and bypass.
The loop uses the working copy of the decision word's step clock. If several
loads meet in one clock, ``load_active`` wins over ``switch_now``, which wins over the
tag. A mode switch keeps A. Words presented while ``soft_rst_i`` is high are ignored.

Assertions and proofs
---------------------

The RTL carries these concurrent assertions:

- A never moves by more than (4 + 2048) * 2^15 in a clock, both terms at their largest,
  and never changes sign by wrapping;
- A does not change in a clock with a freeze, without a valid decision word or with a
  skipped one, except at a restart;
- A is 0 whenever both working shifts are 0;
- a restart loads A with M * 2^16, only in a clock with a bit word;
- a re-init request applies only while one is pending, and at most once;
- the crossing term is 0 in every clock in which ``lock_state_i`` is not TRACK;
- the digital-sum term is 0 in every clock in which ``lock_state_i`` is FREQ_ACQ;
- the lane-3 history holds the bit of the last valid decision word and is clear after a
  soft reset;
- the registered decision word is the word of the clock before, except after a reset;
- the two outputs are valid in the same clocks with the same index and tag.

The proof ``asym_baseline`` runs on ``sw_asym_baseline`` with free inputs, the lock state
and the restart among them, and shows the first four and the history by k-induction
(unbounded, depth 4, bitwuzla). It also keeps its own lane-3 bit and its own restart state
(skipping, restart index and R), forms both terms lane by lane from free crossing values
with the crossing term only in TRACK, the digital-sum term never in FREQ_ACQ and s of the
current phase, and shows that every unfrozen step of a counted decision word is exactly
their saturated sum, that a restart loads exactly M * 2^16, and that a mode with both
shifts at 0 ignores it. Outside TRACK it shows separately that the step is the digital-sum
term alone, and in FREQ_ACQ that A does not move except at a restart, which covers both
gates from the ports. With the crossing term off it shows saturation at both limits: an
unfrozen word of all ones moves A up and one of all zeros moves it down, except at ``2^25
- 1`` and ``-2^25``, where A stays.

The proof ``asym_reinit`` runs on ``sw_asym_reinit`` with free requests, clears, resets
and words, and shows by k-induction (unbounded, depth 3) that the pending flag and index
follow the rules above, that a request applies exactly to the accepted words at or past its
index while it is pending, and that it applies at most once.

Tests
-----

The testbench ``dv/units/asym/tb_sw_asym.sv`` reads stimulus and expected files that
``dv/units/asym/gen_vectors.py`` generates from the cases in ``dv/tests/cases/asym``, and
drives every port from them, ``lock_state_i`` included. The lock state is TRACK unless a
case sets another one or a new random state in every clock. The generator closes the loop
as the top level does. It slices the limited output at zero, on the samples for PR(a,b,a)
and on the mid-points for PR(a,b,b,a), and returns the decisions 2 words plus 2 clocks
later with their samples and the crossings the detector sends, on the target each word was
limited with. Its signal is a DC-free d = 1 stream shaped by PR(1,3,3,1), or by PR(1,2,1)
where the case asks for it, with asymmetry applied as a different gain for marks and
spaces. It carries its own implementation of this page and checks the settling figure on
the baseline that the testbench compares with ``baseline_o`` in every clock. It then
replays the stimulus file through the project model (``sw_model.asym``), with the lock
state, the re-init requests and the envelope mid-point of every clock, and stops when any
field of any expected line differs. The envelope mid-point input is a slow random walk, or
a fixed value where the case sets one. A case can also ask that the baseline stays exactly
where it is over a number of bits, or within a band over a stretch of bits.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``asym_positive``
     - a d = 1 stream with marks stronger than spaces, loop on, with bubbles
   * - ``asym_negative``
     - the same with marks weaker than spaces, a software freeze and a defect freeze
   * - ``asym_dc_step``
     - a DC step of 40 sample units at s = 2, within 4 from 2,000 bits after it
   * - ``asym_cross_step``
     - a DC step of 40 sample units at s = 8 and c = 6 on PR(a,b,b,a), within 4 from
       2,000 bits after it
   * - ``asym_cross_aba``
     - the crossing term alone (s = 0, c = 5) on PR(a,b,a) with bubbles, a software freeze
       and a soft reset, then a DC step of -30 sample units, within 4 from 2,000 bits after it
   * - ``asym_cross_track``
     - the crossing term alone (s = 0, c = 5) on PR(a,b,b,a) with an offset of 30 sample
       units, held at 0 over 2,800 bits in PHASE_ACQ, taken in TRACK, held over 1,200 bits
       in HOLD while the offset goes away, then s = 8 and c = 6 with a new lock state in
       every clock, and a step to -20 in TRACK, within 4 from 2,000 bits after it
   * - ``asym_sum_freq``
     - PR(a,b,a), an offset of 20 sample units at s = 3 and c = 6 held at 0 over 1,200 bits
       in FREQ_ACQ, a new lock state in every clock, then after a clear at s = 2 a step to
       40 held over 2,800 bits in FREQ_ACQ, stepping in HOLD and taken in PHASE_ACQ, within
       4 from 2,000 bits after PHASE_ACQ starts
   * - ``asym_limit``
     - limit equalizer on, bypassed by a tagged switch, a negative boost with the loop
       off, then a command switch to boost 0
   * - ``asym_pinned``
     - samples pinned at -512 and 511, the baseline at both saturation limits
   * - ``asym_reset``
     - soft reset under traffic with bubbles and a word right after it
   * - ``asym_reinit``
     - restarts at the offset and after a DC step of -55 sample units, requests replaced,
       already passed, sent while frozen, ignored with the loop off, cleared by
       ``switch_now`` and by a soft reset, ``BASELINE_ACQ_SHIFT`` 0 with the crossing term
       off, no acquisition phase, and random requests over a walking mid-point in every
       lock state

Every test above passes with ``+verilator+seed+1`` and ``--seed 1``, and every case, the
re-init requests of ``asym_reinit`` included, agrees with the project model in every field
of every clock. In ``asym_reinit`` 51 requests are sent and 29 applied, each as a restart.
The case sets each mid-point well ahead of its restart, so that the average has settled.
After the restart at a DC step to -30 sample units the baseline stays within 3 units of the step over the next 1,000 bits, and
with ``BASELINE_ACQ_SHIFT`` and ``CROSS_SHIFT`` both 0 it stays at 0 through the phase.

Both proofs pass. ``asym_baseline`` runs on the bitwuzla engine, which decides it in
about 15 seconds. With yices it did not finish within the 20 minutes that ``make formal``
allows each proof, on the current loop and on the loop before the restart alike. In
``asym_cross_track`` the baseline stays at 0 and at 30 exactly over its two held stretches.
The measured settling figures are in the table below. The generator run on the
``asym_cross_step`` stream with c = 0 leaves the baseline 40 units off, as the digital-sum
term alone cannot see a step inside the eye.

.. list-table::
   :header-rows: 1

   * - Test
     - Largest baseline error from 2,000 bits after the step
   * - ``asym_dc_step``
     - 3 sample units
   * - ``asym_cross_step``
     - 1 sample unit
   * - ``asym_cross_aba``
     - 1 sample unit
   * - ``asym_cross_track``
     - 0 sample units
   * - ``asym_sum_freq`` (from 2,000 bits after PHASE_ACQ starts)
     - 3 sample units

At the top level the nine asymmetry streams at the recommended shifts
(``top_asym_*_cross``, 20,000 bits, seeds as in the test plan) were run on the RTL of the
current design, which agrees with the model beat for beat on all nine. The columns with
the gate are from these runs. The columns without it come from the model alone, with
neither the gate nor the digital-sum stop in FREQ_ACQ, the pairing of violations and the
averaged restart. ``top_asym_neg_limit_ARC_cross`` misses the baseline band and stands in
``dv/known_failures.txt``. The archive DC step loses lock at the step, the loss re-init
restarts the baseline at 35 units, and TRACK returns 1,616 bits after the step against a
target of 4,000 (``measure.py``), with no unflagged wrong bit.
``top_asym_dc_step_bypass_ARC_vit`` gives the same figures. The two long DC-step streams of ``make targets`` (ARC
over 200,000 bits and DVD8 over 400,000) have not been run on the current design. In
their last run they matched the model beat for beat on the RTL and met every target.

.. list-table::
   :header-rows: 1

   * - Test
     - Lock (bits), with gate
     - Baseline error, with gate
     - Lock (bits), without
     - Baseline error, without
   * - ``top_asym_pos_limit_BD2_cross``
     - 880
     - 2.0
     - 701
     - 2.0
   * - ``top_asym_neg_bypass_BD2_cross``
     - 496
     - 1.5
     - 497
     - 1.5
   * - ``top_asym_dc_step_limit_BD4_cross``
     - 680
     - 2.9
     - 685
     - 2.9
   * - ``top_asym_pos_bypass_ARC_cross``
     - 1,545
     - 3.0
     - 917
     - 3.0
   * - ``top_asym_neg_limit_ARC_cross``
     - 4,837 (fails)
     - 7.5 (fails)
     - 2,036
     - 3.5
   * - ``top_asym_dc_step_bypass_ARC_cross``
     - 11,616 (1,616 after the step)
     - 3.3
     - 11,642, 8 unflagged errors
     - 3.3
   * - ``top_asym_pos_bypass_DVD8_cross``
     - 937
     - 2.0
     - 682
     - 2.5
   * - ``top_asym_neg_bypass_DVD8_cross``
     - 796
     - 1.5
     - 728
     - 1.5
   * - ``top_asym_dc_step_bypass_DVD8_cross``
     - 448
     - 2.5
     - 449
     - 2.5

The baseline error is the largest distance in sample units from the level, from 2,000 bits
after the start or the step, as ``measure.py`` gives it. Only one seed per stream was run, so
these figures do not yet say whether the gate should stay.

Synthesis
---------

The unit is timed alone under the port budgets of the constraints, where ``decision_i``
arrives at 4.0 ns and every other input at 2.5 ns. ``make synth-place
PLACE_UNITS=sw_asym`` places it and runs the flow's timing repair. After repair it has
11,237 cells and a worst setup slack of +0.889 ns at the slow corner, the same with the
reset paths timed. The worst path runs from ``envelope_mid_i`` through the mid-point add,
the restart correction and the clip into the held clips of the limit equalizer.

.. list-table::
   :header-rows: 1

   * - Path
     - Setup slack after repair
   * - ``envelope_mid_i`` to the held clips
     - +0.889 ns
   * - decision register to A (count, crossing sum, shifts, three-way sum)
     - +0.971 ns
   * - held clips to the limited output register (boost stage)
     - +1.048 ns
   * - ``bit_word_i`` to the held clips
     - +2.080 ns
   * - ``decision_i`` to the decision register
     - +7.705 ns

Before placement the unit has 11,712 cells and +2.063 ns (``make synth-units``).
