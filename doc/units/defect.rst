Defect detector
===============

The defect detector watches the bit word from the interpolator for the two kinds of
damage an optical disc shows: a dropout, where the signal amplitude collapses, and a
bright defect, where the whole signal moves up because less light is absorbed. It follows
the peak and bottom envelopes of the samples, decides per word whether the word is
defective, and reports each defect with the index of its first and last bit. The
envelopes take several words to follow a defect, so a word test beside them compares
every word with a slow reference and catches defects of a few bits. While a
defect or its post-guard lasts it raises ``freeze``, which puts the timing loop into HOLD
and stops the equalizer taps, the Viterbi levels and the baseline loop. It also marks an
erasure on every bit of the defect and its guards at the framer input. The mid-point of the
two envelopes goes to the asymmetry unit, which restarts its baseline from it on a re-init.

The unit is ``sw_defect`` in ``rtl/defect`` with the file list ``rtl/defect/sw_defect.f``.
Its submodules are ``sw_defect_env`` (envelope followers and the defect condition) and
``sw_defect_mark`` (defect state, guards, the mark line and the marking stage).

Ports
-----

==================  ===  ====================  =====================================================
Port                Dir  Type or width         Meaning
==================  ===  ====================  =====================================================
``clk_i``           in   1                     80 MHz clock
``rst_ni``          in   1                     asynchronous reset, active low
``soft_rst_i``      in   1                     datapath soft reset (``CTRL.DP_RESET``), synchronous,
                                               level
``mode_ctrl_i``     in   ``mode_ctrl_t``       ``load_active`` and ``switch_now`` are used
``cfg_active_i``    in   ``mode_cfg_t``        active mode entry, the ``defect`` fields
``cfg_pending_i``   in   ``mode_cfg_t``        pending mode entry, the same fields
``bit_word_i``      in   ``bit_word_t``        bit word from the interpolator (``valid``, ``index``,
                                               ``sample``, ``tag`` are used)
``detect_i``        in   ``detect_word_t``     word from the detector select
``defect_o``        out  ``defect_state_t``    defect state towards the adaptive loops and the
                                               registers
``detect_o``        out  ``detect_word_t``     ``detect_i`` with the defect erasures added, to the
                                               framer
``envelope_mid_o``  out  ``sample_t``          mid-point of the envelopes, to the asymmetry unit's
                                               ``envelope_mid_i``
``defect_mark_o``   out  1                     defect mark D of the ``detect_o`` word, 1 when the
                                               defect marks of any of its lanes are set
==================  ===  ====================  =====================================================

``defect_o.freeze`` goes to the timing loop's ``hold_req_i``, to the adaptive equalizer,
to the Viterbi detector and to the asymmetry unit. ``start`` and ``stop`` drive
``hw_events_t.defect_start`` and ``defect_end`` (``CNT_DEFECT``, ``IRQ_DEFECT_START``,
``IRQ_DEFECT_END``), and ``active``, ``first`` and ``last`` drive ``STATUS`` and
``DEFECT_LAST``.

Fields
------

=================  ======================  ========================  ==================================
Field              Word and bits           Format                    Meaning
=================  ======================  ========================  ==================================
``ATTACK_SHIFT``   ``DEF_ENV`` [4:0]       unsigned, 0 to 31         gain 2^-a of an envelope moving
                                                                     outwards
``DECAY_SHIFT``    ``DEF_ENV`` [12:8]      unsigned, clamped         gain 2^-d of an envelope moving
                                                                     inwards
``DROPOUT_LEVEL``  ``DEF_LEVEL`` [9:0]     unsigned sample units,    a dropout starts when the
                                           clamped                   amplitude falls below this
``BRIGHT_LEVEL``   ``DEF_LEVEL`` [25:16]   two's complement sample,  a bright defect starts when the
                                           clamped                   bottom envelope rises above this
``DROPOUT_HYST``   ``DEF_HYST`` [9:0]      unsigned sample units,    a dropout ends when the amplitude
                                           clamped                   is back above ``DROPOUT_LEVEL``
                                                                     plus this
``BRIGHT_HYST``    ``DEF_HYST`` [25:16]    unsigned sample units,    a bright defect ends when the
                                           clamped                   bottom envelope is back below
                                                                     ``BRIGHT_LEVEL`` minus this
``PRE_GUARD``      ``DEF_GUARD`` [7:0]     unsigned bits, clamped    erased bits before the first
                                                                     defective bit, used up to 60
``POST_GUARD``     ``DEF_GUARD`` [19:8]    unsigned bits, 0 to 4095  erased and frozen bits after the
                                                                     last defective bit
=================  ======================  ========================  ==================================

The registers clamp the fields when the word is written (:doc:`../interface`, Clamps).
The unit itself takes any value, and a working copy of zeros, as after a soft reset,
turns the detector off: no defect is ever reported and nothing is erased.

Recommended settings
~~~~~~~~~~~~~~~~~~~~

The front-end gain puts long runs at about +/-256 sample units, so the envelope
amplitude of clean data is about 400 and that of a dropout about 140 at the operating
point. These values are also the rows of the model's mode tables:

==================  ===  ===============
Field               ARC  every other row
==================  ===  ===============
``ATTACK_SHIFT``    1    1
``DECAY_SHIFT``     2    2
``DROPOUT_LEVEL``   144  168
``DROPOUT_HYST``    128  120
``BRIGHT_LEVEL``    128  128
``BRIGHT_HYST``     64   64
``PRE_GUARD``       60   60
``POST_GUARD``      64   64
==================  ===  ===============

The dropout level must sit below every amplitude that clean data reaches, and clean data
dips lowest where there is little noise. With the decay of 2^-2 per word the envelopes
follow a run of the shortest marks down within a few words, and a long mark right after
such a run lifts the bottom envelope before the peak has recovered. On the clean lock
streams at 26 dB this brings the amplitude down to 176 on ARC, 178 to 185 on the CD and
DVD rows and 198 on the BD rows, and to 160 once in 60,000 bits on ARC
(``top_lock_ARC_ci``). The levels lie 16 sample units under those minima on ARC and at
least 10 on the other rows, and no word of the streams below dips under them.

.. table:: Clean lock streams at 26 dB, two seeds from both signs of the 2 % offset with nominal, long and short marks, 20,000 bits each (``make defect-sweep``)

   ====  ==================  =================  ===========================
   Row   Smallest amplitude  ``DROPOUT_LEVEL``  Dips below the level      
   ====  ==================  =================  ===========================
   CD1   180                 168                0
   CD8   178                 168                0
   CD24  183                 168                0
   DVD1  178                 168                0
   DVD4  179                 168                0
   DVD8  185                 168                0
   BD1   198                 168                0
   BD2   198                 168                0
   BD4   199                 168                0
   ARC   176                 144                0
   ====  ==================  =================  ===========================

At the operating point the noise lifts clean data to at least 179 on ARC and 217 on every
other row, and the envelope amplitude inside a dropout has a median of 121 (CD8) to 176
(BD4) and reaches 294 (DVD8), over three streams of 20,000 bits per row and kind
(``make defect-sweep``, seeds 100 to 102, offset 0). Such a dropout is seen on the first
word that dips below the level, and the latency bound of `Detection latency and
pre-guard`_ holds at any level because its band is tied to the level.
The band is chosen so that the dropout ends at 288 (272 on ARC), above nearly every
amplitude seen inside a dropout. A noise peak sometimes reaches it, and the post-guard
covers the short break that follows (see `Results on the model`_).

``BRIGHT_LEVEL`` must lie between 50 and 225 at that amplitude. A bright defect moves the
bottom envelope to about +256, and the closer the level lies to it, the later the defect
is seen. At 300 the bright defect of the ``bright`` stream on BD4 is seen about 76 bits
in, past the pre-guard, and 14 bits in error leave without an erasure. Below 50 the
bottom envelope of ordinary data crosses the level at times, and at 25 a DVD8 stream is
erased so often that it locks at bit 18,518 instead of 622. Inside a bright defect the
bottom envelope dips to 123 (DVD8), so the flag needs the band of 64 below the level to
stay up. The table was measured with no hysteresis band and has not been repeated with
the bands above.

.. table:: ``BRIGHT_LEVEL`` on the model, ``bright`` stream, seed 54, 20,000 bits, unflagged errors in the defect

   ================  ===  ==================  ===
   ``BRIGHT_LEVEL``  BD4  DVD8                BD2
   ================  ===  ==================  ===
   25                0    0 (lock at 18,518)  0
   50 to 225         0    0                   0
   250               2    0                   0
   275               8    1                   4
   300               14   1                   4
   ================  ===  ==================  ===

Envelope followers
------------------

The detector steps once per valid bit word. Let x0 to x3 be the four samples of word k,
``M = max(x0..x3)`` and ``m = min(x0..x3)``. The envelopes P (peak) and B (bottom) are
18-bit two's complement values with 8 fraction bits, so one sample LSB is 256. After
``rst_ni`` or a soft reset P = 511 * 256 and B = -512 * 256, a full-scale amplitude, so
the detector never starts in a dropout. For each word, with ``>>>`` the arithmetic right
shift (towards minus infinity), a the attack shift and d the decay shift::

    dP = M * 256 - P                      (19 bits)
    P' = P + (dP >>> a)  if dP > 0,   else  P + (dP >>> d)
    dB = m * 256 - B                      (19 bits)
    B' = B + (dB >>> a)  if dB < 0,   else  B + (dB >>> d)

Each envelope moves towards the word's extreme and never passes it, so P and B stay
within the sample range and need no saturation. A shift of 0 jumps to the extreme at
once, and a shift above 18 leaves at most one fraction LSB of movement per word. For
example, with P = 200 * 256, a word whose largest sample is 20 and d = 2, dP = -46080
and P' = 200 * 256 - 11520, which is 155 sample units.

Envelope mid-point
~~~~~~~~~~~~~~~~~~

The mid-point of the envelopes after a word is their mean in sample units, rounded half
up::

    mid = (P' + B' + 256) >>> 9              (10-bit sample, -512 to 511)

After a reset P + B = -256, so the mid-point of the reset envelopes is 0. For example,
P' = 200.5 * 256 and B' = -180.25 * 256 give (51328 - 46144 + 256) >>> 9 = 10.

``envelope_mid_o`` is defined by word order. In every clock it is the mid-point after the
next-to-last bit word accepted before that clock, counted since the last ``rst_ni`` or soft
reset, and 0 while fewer than two words have been accepted. In the clock in which bit word
k arrives it is therefore the mid-point after word k - 2, whatever the spacing of the
words. The word before last is used because at the full rate the envelopes of word k - 1
are written only at the end of the clock of word k. The unit keeps the mid-points after the
last two envelope updates and selects by whether the extremes stage holds a word.

Defect condition
----------------

The dropout flag D and the bright flag F are kept from word to word and are 0 after
``rst_ni`` or a soft reset. Each flag rises at its level and falls only once the envelope
has come back past the level by its hysteresis. With L the dropout level, H the bright
level (a two's complement sample), Hd and Hb the two hysteresis fields, and the envelopes
after word k::

    D[k] = (L != 0) and ( P' - B' < L * 256
                          or (D[k-1] and P' - B' < (L + Hd) * 256) )
    F[k] = (H != 0) and ( B' > H * 256
                          or (F[k-1] and B' > (H - Hb) * 256) )
    c[k] = D[k] or F[k]

Word k is defective when ``c[k]`` is 1, or when the word test below flags it. The difference P' - B' is signed, so a peak
envelope that has fallen below the bottom envelope also counts as a dropout. L + Hd is
formed in 11 bits and H - Hb as a 12-bit signed value, so neither wraps. For example,
with L = 168 and Hd = 120 a dropout starts on the first word whose amplitude is below 168
and lasts until a word brings it to 288 or more. A level of 0 clears its flag at once.
The flags use the fields of the word that is being decided, so a mode switch that changes
a level or a band applies from the tagged word on.

Word test
~~~~~~~~~

With a decay of 2^-2 per word the envelopes need five to ten words to fall below
``DROPOUT_LEVEL`` or rise past ``BRIGHT_LEVEL``, so a defect shorter than about 24 bits
passes them unseen. The word test judges every sample against a slow reference S instead,
and flags a word on two or three samples in a row, so that a defect of a few bits is seen
wherever it falls within or across words and whatever its edges. S follows the envelope
mid-point at 2^-6 per word and so stays near the DC level of the signal. S has the format
of the envelopes, is 0 after ``rst_ni`` or a soft reset, and for word k, with P and B the
envelopes before the word::

    S' = S + ((((P + B) >>> 1) - S) >>> 6)

S holds instead (S' = S) when the envelopes before the word already stand in a defect, that
is when ``L != 0`` and ``P - B < L * 256``, or ``H != 0`` and ``B > H * 256``, with the
fields of word k. Otherwise a long bright defect would drag S up towards its lifted
mid-point, and the clean samples after it would sit near S and keep the defect going.
Word k uses S, the value before this step. Let x0 to x3 be its samples and x-2 and x-1 the
samples in lanes 2 and 3 of the word before. With L the dropout level, H the bright level
and Hb the bright band of word k, Q = L - 128 and ``e_i = x_i * 256 - S``:

- sample i is quiet when ``|e_i| < Q * 256``, near when ``|e_i| < (Q + 8) * 256`` and
  low-lying when ``|e_i| < (Q + 40) * 256``;
- the word is quiet when ``L > 128`` and two samples in a row among x-1 to x3 are quiet,
  three samples in a row among x-2 to x3 are near, or three samples in a row among x-2 to
  x3 are low-lying and flat, which means that each of the two differences between them
  (``x_i - x_(i-1)``) is less than 16 in magnitude;
- the word is lifted when ``H != 0`` and a sample lies above ``S + (H + 256) * 256``, or
  two samples in a row among x-1 to x3 differ by more than ``H + 256``;
- the word is low when ``m * 256 - S > (H + Hb) * 256`` and high when
  ``M * 256 - S > (H + 224) * 256``, and it is a lifted pair when ``H != 0``, it and the
  word before are both low and at least one of them is high.

Word k is a hit when it is quiet, lifted or a lifted pair. The quiet, near and low-lying
flags of x-2 and x-1 are those that word k - 1 computed with its own S and fields. The fields
are those of word k.

A word with a fresh lane (``bit_word_i.fresh``) is not judged. It is no hit and no near
miss, and it does not count as the word before, so the next word is judged like a first
word: its x-2 and x-1 count as neither quiet, near nor low-lying, its differences to them
are not taken, and it is not low. Everything else (envelopes, flags and S) runs on the fresh
word as usual. We skip these words because they are built from the zero history of the
front end (:doc:`front_end`, Working copies and restarts), which every restart brings back:
``rst_ni``, the soft reset, ``load_active`` and ``switch_now``. Judged, such a word would
often be quiet, because its first samples lie near 0 and S, after a reset, is 0. After a
reset the fresh lanes are bits 0 to 14, in words 0 to 3, at every rate (:doc:`interp`,
Interpolation). After a mid-stream restart they are the bits interpolated from the first 14
samples of the new stream. They reach the detector some clocks after the command, behind
the words still in flight, which is why the flag travels with the samples and no count of
words from the command is used. A mode switch does not touch the envelopes, so a restart
that leaves several words of low amplitude can still start a dropout by the envelopes, which
only erases.

Noise gate
^^^^^^^^^^

A hit flags the word unless the noise gate is shut. The gate measures the noise, not the
defects. It counts near misses, which noise at the operating point gives often and clean data
at 26 dB and above gives almost never, and it counts none of the hits. Sample i is close
when ``|e_i| < (Q + (Q >> 2) - 2) * 256``, with ``>>`` an arithmetic shift, which is the near
band of 48 at the level of 168 and 18 at the archive level of 144. Word k is a near miss when
it is no hit and either ``L > 128`` and two samples in a row among x-1 to x3 are close, or
``H != 0`` and one of x0 to x3 lies below ``S - (H + 256) * 256``, as far below S as a lifted
sample lies above it. The close flag of x-1 is the one word k - 1 computed, like the other
flags of the word before. A near miss is counted one word late and only when the words on
both sides of it are no hit, so that the edges of a defect never count. With G (20 bits), A
and R all 0 after ``rst_ni`` or a soft reset, every valid word steps::

    short[k] = hit[k] and G < 1536
    G'       = G - (G >> 9) + (1024 if A and not hit[k] else 0)
    A'       = miss[k] and not R
    R'       = hit[k]

G never exceeds its fixed point 2^19, so it cannot wrap. The leak stops at 511 because
``G >> 9`` is 0 below 512, so a single near miss (at most 1,535) never shuts the gate, and
two within about 150 words do. With near misses 20 words apart the gate is shut from the
second word after the second one, and it opens again 166 words after the last of two, 387
after the last of three and 647 after the last of five. Hits never move G, so a train of
defects cannot shut the gate by itself, however close the defects are. While the gate is
shut the envelopes alone see a defect, within the latency bound of `Detection latency and
pre-guard`_.

For example, with the recommended ``DROPOUT_LEVEL`` of 168, Q = 40: two samples in a row
within 40 sample units of S, three within 48, or three within 80 that move by less than 16
from one to the next, make a word quiet, and two within 48 make a near miss. A dropout to a
tenth of the signal leaves its samples within about 36 units of S (the long-run level of
about 330 times 0.1, plus noise), while the samples of clean data never come within 54 units
of S two in a row on the BD rows, 62 on DVD and 98 on CD, and three in a row within 67, 91
and 118, at 26 dB and above. The flat run catches a dropout over a long run, whose samples
sit still at a tenth of the long-run level, while clean samples that close to S lie on a
transition and move fast. A bright defect lifts the signal by some 300 to 500 units: a
sample lands above S + 384 at the recommended ``BRIGHT_LEVEL`` of 128, or the jump onto or
off the lifted samples exceeds 384, while clean data reaches 369 (on the archive row, 330 on
BD) and jumps by at most 333 between neighbouring samples. Clean data reaches 374 below S
on the archive row at 26 dB, so the deep sample of a near miss lies outside it too.

The archive row is the hard case. Its level of 144 gives Q = 16, and its clean 2T runs bring
two samples in a row within 10.6 units of S at 26 dB with marks 10 % long or short, and
three within 23, so the pair band of 16 and the near band of 24 reach over clean data and
start a few false defects there (`Short defects`_). A short archive dropout leaves samples
at 25 to 40 units from S, so a narrower pair band misses it, and we keep the bands. The
close band grows with a quarter of Q so that it is only 18 on that row. Clean 2T runs then
rarely make near misses, which would otherwise keep G high and shut the gate against real
defects.

The bands are tied to ``DROPOUT_LEVEL`` rather than set by fields of their own, and the
registers clamp ``DROPOUT_LEVEL`` to at least 144, so that the quiet test is never off
(:doc:`../interface`, Clamps). The unit itself takes any level. At 128 or less the quiet
test and the close pair are off.

Defects and guards
------------------

A defect is a run of defective words. Its first bit is lane 0 of the first defective
word, and its last bit is lane 3 of the last one. The unit keeps a count R of post-guard
bits still owed from the current word on, 0 after reset. For every valid word k, with
``index`` the index of its lane 0 and G the post-guard of the word:

===========  ====  ===============================================================================
Before       c[k]  Result
===========  ====  ===============================================================================
not active   1     ``start`` pulse, ``active`` = 1, ``first`` = ``index``, lanes 0 to 3 marked
active       1     lanes 0 to 3 marked
active       0     ``stop`` pulse, ``active`` = 0, ``last`` = ``index - 1``, R = max(R, G), then
                   lanes as below
not active   0     lanes as below
===========  ====  ===============================================================================

In the last two rows lane i is marked when i < R. After every valid word, defective or
not, R = max(R - 4, 0). The ``freeze`` output is high when any lane of the word is marked.

R keeps counting down through a defect, and a stop keeps the larger of the new guard and
the bits still owed. A later defect therefore never shortens the guard of an earlier one,
even when a mode switch has lowered G in between. For example, a defect ending at bit 187
with G = 40 is owed bits 188 to 227. If a tagged word then sets G to 16 and a second
defect covers bits 192 to 199, its stop finds R = 28 (bits 200 to 227) and keeps it, so
bits 216 to 227 stay erased.

Let Rs be the count that a stop sets. ``freeze`` is high for every defective word and
for the words that hold the next Rs bits, and it falls after exactly ``ceil(Rs / 4)``
clean words when Rs is above 0. Rs is the stop word's G unless the guard of an earlier
defect reaches further, and it never exceeds 4095. A defect that starts inside the
post-guard of the previous one is a new defect with its own ``start`` pulse, and
``freeze`` stays high between them, so the timing loop holds through both as one hold and
its hold limit counts the whole span (see :doc:`timing_loop`).

The pre-guard marks the P bits before ``first``, where P is the pre-guard of the first
defective word clamped to 60. It is ORed into the marks of the earlier words when the
``start`` pulse is given, so it never removes a mark either. Taken together, bit n carries
a defect erasure exactly when it lies in ``[first - P, last + G]`` of some defect, with P
taken from the defect's first word and G from its stop word (modulo 2^16, and with
``last`` open while the defect lasts). Overlapping intervals merge.
``first`` and ``last`` are reported without guards, and ``last`` keeps the value of the
previous defect until the current one ends.

The defect flags of the incoming bit word (``bit_word_i.defect``) are not used. The
erasures that ``detect_i`` already carries are kept, and the defect marks are ORed into
them. ``defect_mark_o`` gives the defect marks alone, ORed over the word's lanes, so the
monitors can tell a defect from the other erasures.

Mark line and pre-guard limit
-----------------------------

The bits themselves are never buffered. The marks of each word travel in a word-gated line
of flags beside the data path and meet the same word at the framer input, where they are
ORed into ``detect_i.erase``. The line holds the 15 words before the one being decided, so
a pre-guard can reach 60 bits back.

The limit follows from the latency table of :doc:`../datapath`. The copy of bit word j
reaches the marking stage 8 clocks after bit word j + 15 arrived at the defect detector,
on the threshold path and on the Viterbi path alike. The mark of word k is known 3 clocks
after the word arrived, and at that time words k - 15 to k - 1 are still in the line
whatever the rate. Every latency is counted in words, so the limit of 60 bits holds at
every rate, and at the lowest rate (CD 1x at D = 8, about 74 clocks per word) the words
are only further apart in time. A larger ``PRE_GUARD`` is clamped to 60 when the working copy is loaded. A
simulation assertion checks that the index of the word leaving the line equals the index
of ``detect_i`` in the same clock.

Timing and latency
------------------

=============================================================  =====  ======
Path                                                           Words  Clocks
=============================================================  =====  ======
bit word to ``defect_o`` (freeze, start, stop, first, last)    0      4
``detect_i`` to ``detect_o`` and ``defect_mark_o``              0      1
bit word k to ``envelope_mid_o``, by word order as above       2      0
marks of bit word k to the marking stage                       15     8
=============================================================  =====  ======

A bit word that arrives in clock t is reduced to M and m at the end of t, the envelopes
update at the end of t + 1, the condition is registered at the end of t + 2, and the
defect state and the word's marks are registered at the end of t + 3. The word test runs
beside the envelopes. Its per-sample flags and its hit are formed in t + 1 and registered with
the envelopes, and the gate is applied to the hit in t + 2, so the test adds no latency. ``defect_o`` shows
the result from clock t + 4 until the next valid word changes it. ``start`` and ``stop``
are high for one clock.

Detection latency and pre-guard
-------------------------------

What matters for the erasures is the detection latency in bits, from the first bit of a
defect to ``first``, the lane 0 of the first defective word. It comes from the envelope's
own response, because both envelopes move inwards at 2^-d per word. We bound it for
defects that are deep enough to be told from data:

- a dropout whose samples all lie within a band 64 sample units narrower than L;
- a bright defect whose samples all lie at least 64 sample units above H.

Take a dropout that starts at lane 1 of word w. Word w still carries clean samples, so the
envelopes may hold anything up to full scale (P - B = 1023 sample units) after it. After j
dropout words each envelope has closed on the band by ``(1 - 2^-d)^j``, so the amplitude is
at most the band plus ``1023 * (1 - 2^-d)^j``, and the dropout is seen once that
remainder is below 64. The arithmetic shift rounds an inward step of the peak up and one
of the bottom down by less than one fraction LSB, which does not change the counts below.
The bright defect is the same with the bottom envelope alone, which starts no lower than
-512 and closes on a level at most H + 64 = 289.

.. table:: Largest detection latency

   ==================================  ===============  ==============  ===============
   ``DECAY_SHIFT``                     Dropout words j  Bright words j  Latency in bits
   ==================================  ===============  ==============  ===============
   0                                   1                1               3
   1                                   4                4               15
   2 (recommended, largest allowed)    10               9               39
   ==================================  ===============  ==============  ===============

The latency is 4 j - 1 bits, the worst case being a defect that starts at lane 1. The
dropout count holds for every L, because the band is tied to L, and the bright count is
largest at H = 225. With a clean amplitude of about 512 instead of full scale, the
recommended settings see a dropout after at most 7 words (27 bits). A ``DECAY_SHIFT`` of
3 would need 21 words (83 bits), more than the mark line can reach back, so the registers
clamp the field to 2.

The erasure must begin before the first bit whose decision the defect can spoil, which
lies ahead of the defect's first bit. The PR(a,b,b,a) response reaches 3 bits back, and the
Viterbi survivors of the bits just ahead of the defect merge only after some of its
samples. The registers therefore clamp ``PRE_GUARD`` to at least 56 bits, the latency of
39 bits plus 17 bits ahead of the defect, and the unit uses at most 60.

The timing loop restores its integrator from its HOLD copy, taken 16 decision words
before HOLD (:doc:`timing_loop`, HOLD copy), and its decision word for bit word k arrives
3 words plus 4 clocks after the bit word, so the copy predates the defect when the
detection takes at most 19 words. The largest latency of 10 words meets that. The monitors
of the timing loop and the lock-quality check wait for ``defect_mark_o`` of the last
word they judged, which is final 15 words after that word, so they allow these 39 bits
with 5 words to spare (:doc:`timing_loop`, Verdicts and the defect detector).

The word test can only add defective words, so it never delays a defect that the
envelopes see, and the bound above holds with it. A defect that it sees alone is flagged
on the second word of its quiet or lifted pair, a few words after its first bit and well
inside the pre-guard.

The bound does not cover a shallow defect, one that leaves more amplitude than the band
allows. Such a defect is seen late or not at all, and its bits are left to the
lock-quality check. At the operating point the noise alone spreads the samples of a
dropout wider than the band, so there the bound is not a proof. The envelope amplitude
inside a dropout to 10 % of the signal has a median of about 140, close to the levels of
144 and 168, so the dropout is usually seen early, on the first word that dips below the level
(see `Results on the model`_). The detection latency at the operating point has not been
measured bit by bit.

Results on the model
--------------------

``make defect-sweep`` runs the top model with the recommended settings on streams of
20,000 bits with one defect of 500 bits in the middle, a dropout to 10 % of the signal or a
bright defect. Each row gets four seeds (100 to 103) at frequency offset 0 and four at +2 %
with 0.5 % rate modulation, for each kind of defect, at its operating point and 3 dB
above it.

.. table:: Defect starts in 8 streams of each kind, and streams with unerased output out of 16 (``make defect-sweep``)

   ====  ==================  =================  ================  ===============  =================  ===============
   Row   Dropout, op. point  Bright, op. point  Dropout, +3 dB    Bright, +3 dB    Unerased, op.      Unerased, +3 dB
   ====  ==================  =================  ================  ===============  =================  ===============
   BD1   43                  43                 50                49               16                 16
   BD2   45                  45                 37                37               15                 16
   DVD8  55                  50                 36                35               0                  3
   BD4   140                 164                31                31               0                  16
   ARC   40                  39                 38                39               0                  6
   CD8   126                 115                22                23               14                 16
   ====  ==================  =================  ================  ===============  =================  ===============

No stream of either kind leaves an unflagged wrong bit inside its defect, at either point.
These two steps were not run again after the settling words, the pair band of `Word test`_
and its near-miss gate, so the counts of starts belong to the gate that counted hits.
The starts are counted over the whole stream, and the dropout and the bright stream of one
seed give nearly the same count, so most of them lie outside the 500-bit defect. The sweep
does not say where they fall, and it no longer tells how often the defect itself is seen
or broken up. A noise peak inside a dropout can lift the envelope amplitude to the release
of 288 (272 on ARC), and the post-guard of 64 bits covers such a break as long as it lasts
at most 64 bits, so the erasure and the freeze go on without a gap. On the dropout streams
of the envelope statistics above the longest break is 40 bits on BD4 and 28 on DVD8.

The sweep also reports how far ahead of the defect's first bit the erasure begins, on the
streams that leave an unerased bit within 128 bits ahead of it. At +3 dB that is 45 to 48
bits on 4 BD4 streams, so with a pre-guard of 60 those defects were seen within 15 bits
of their first bit, inside the bound of 39. At the operating point one BD1 stream
qualifies, at 41 bits.

A stream that is erased throughout shows no unflagged bit whatever the detector does. At
the operating point the timing loop of the model delivers unerased bits on the BD1, BD2
and CD8 streams only, so the other rows are measured there by their erasures alone.

Short defects
~~~~~~~~~~~~~

``make defect-sweep`` also runs the word test on one stream per row, kind, edge and noise,
seed 100, from a 0.4 % offset, with sixteen defects of 4 to 34 bits (even lengths) from bit
6,000 on, 700 bits apart. Dropouts to 10 % of the signal, bright defects and lifts of 480
sample units run with abrupt edges at noises of 0.5 and 1.5 codes (42.1 and 32.5 dB), and
dropouts and bright defects with the channel's ramp of 8 bits at 0.5 code, 26 dB and the
operating point. A defect counts as seen when a word within one word of it is defective.

With abrupt edges at either noise, and with ramps at 0.5 code and 26 dB, every short
defect of every row is seen and none leaves an unflagged wrong bit, with two exceptions. The
abrupt bright defect of 10 bits on CD24 is missed at both noises without an unflagged bit.
The ramped bright defect of 10 bits on ARC at 0.5 code is missed and leaves 4 wrong bits
unflagged, so this step of ``make defect-sweep`` fails. Only its second word can be a lifted
pair there, and its largest sample lies 350 above S against the high mark of 352, so
whether such a defect is seen depends on where its samples fall.

Trains come closer. The sweep's ``--train`` step runs one stream per row, kind, noise and
detector (seed 100, 0.4 % offset, 20,000 bits) with defects of 4 to 30 bits and 100 to 500
bits apart from bit 6,000 on, 41 per stream, all with abrupt edges:

.. table:: Trains of short defects with abrupt edges, seed 100, 12 streams of 41 defects per row (``make defect-sweep``, its ``--train`` step)

   ====  =======  ======  =========
   Row   Defects  Missed  Unflagged
   ====  =======  ======  =========
   CD1   492      0       0
   CD8   492      0       0
   CD24  492      2       2
   DVD1  492      0       0
   DVD4  492      0       0
   DVD8  492      0       0
   BD1   492      0       0
   BD2   492      0       0
   BD4   492      0       0
   ARC   492      0       0
   ====  =======  ======  =========

The two defects missed on CD24 are the same abrupt bright defect of 10 bits at 1.5 codes,
once with each detector, which the spaced streams above miss on that row too. With the
threshold detector its decisions go wrong past its last bit, and 2 wrong bits leave
unflagged 6 bits after it (bits 18,048 and 18,049), so this step fails. The step counts
every unflagged wrong bit of a train, because a missed defect spoils decisions beyond the
bits that it covers.

A short defect whose samples all stay inside the range of clean data passes the word test
unseen. Through the front-end FIR the edges of an abrupt dropout ring, so its samples lie
25 to 114 units from S and step by up to 84, and a lift of 480 can leave every sample of a
5-bit space below the tallest clean marks. Such defects are left to the residual bursts of
the lock-quality check (:doc:`lqc`, Residual bursts), which erase the windows around them
but do not freeze the loops.

At the operating point the noise keeps the gate shut for most of each stream, so most short
defects are left to the envelopes, which miss them. The missed defects leave unflagged wrong
bits on the rows whose streams deliver unerased bits there:

.. table:: Short defects with ramps at the operating point, on the streams with unerased output (``make defect-sweep``)

   ====  ================================  =========  =========================  =========
   Row   Dropouts missed (bits)            Unflagged  Bright defects missed      Unflagged
   ====  ================================  =========  =========================  =========
   CD8   4, 8, 10, 14 and 16               25         4, 8 and 10                0
   BD1   4 to 16                           17         4 to 10                    7
   BD2   every one                         13         4 to 22 and 26 to 30       4
   ====  ================================  =========  =========================  =========

A dropout of a few bits cannot be told from the noise by amplitude at the operating point,
where the noise is about 0.3 of the long-run level. The same run counts defect starts on
clean streams of 20,000 bits, six per row and noise (both signs of the 2 % offset with 0.5 %
modulation, nominal, long and short marks):

.. table:: Defect starts on six clean streams per row, seed 100 (``make defect-sweep``)

   ====  ======  ======  ==============  ===============
   Row   26 dB   20 dB   +3 dB over op.  Operating point
   ====  ======  ======  ==============  ===============
   CD1   0       0       26              71
   CD8   0       0       16              44
   CD24  0       0       34              29
   DVD1  0       7       28              12
   DVD4  0       9       21              21
   DVD8  0       20      19              41
   BD1   0       9       16              56
   BD2   0       11      24              69
   BD4   0       25      39              116
   ARC   9       59      67              95
   ====  ======  ======  ==============  ===============

Every start comes from the word test, and none lies in the first words after the reset at
26 dB or 20 dB. The archive row keeps 9 starts at 26 dB, from the pair and near bands on its
clean 2T runs (`Word test`_), so the short-defect step of ``make defect-sweep`` fails on that
row too. Between 20 dB and the operating point every row gains starts on noise peaks, most
where near misses are too rare to keep the gate shut. Each start erases and holds like any
other defect and sends no bit unflagged.

Soft reset and mode switching
-----------------------------

=========================================  ======================================================
Event                                      Effect
=========================================  ======================================================
``rst_ni`` low or ``soft_rst_i`` high      envelopes to full scale, no defect, R = 0, ``first``
                                           = ``last`` = 0, mark line empty, working copy 0, both
                                           outputs bubbles, ``envelope_mid_o`` 0, no ``stop``
                                           pulse for a defect cut short, S and the gate at 0, no
                                           word before
``load_active``                            working copy from the active entry
``switch_now``                             working copy from the pending entry
valid word with ``tag.active``             working copy from the pending entry, used for this
                                           whole word
=========================================  ======================================================

A word uses the working copy as it is in the clock in which the word arrives, or the
pending entry when the word carries ``tag.active``. The fields travel with the word
through the pipeline, so a load in one clock affects words that arrive in later clocks.
If several loads meet in one clock, ``load_active`` wins over ``switch_now``, which wins
over the tag. A mode switch does not touch the envelopes or a defect in progress. Words
presented while ``soft_rst_i`` is high are ignored, and ``detect_o`` carries no word in
the clock after.

The synthesis figures of the unit are on :doc:`../implementation`.

Assertions and proofs
---------------------

The RTL asserts that ``active`` implies ``freeze``, that ``start`` and ``stop`` are never
high together, that the index leaving the mark line equals ``detect_i.index`` whenever
both are valid, that ``detect_o.erase`` contains ``detect_i.erase`` of the previous clock,
that each envelope moves towards the word's extreme and never passes it, that S holds on a
word whose envelopes before it stand past a level, and that G stays at or below 2^19, the
fixed point of its leak, so its 20 bits never wrap. The properties of ``defect_freeze`` and
``defect_hyst`` below are concurrent assertions as well.

Two proofs run on ``sw_defect_mark`` with the defect condition as a free input, one on
``sw_defect_env`` with free words and fields, and one on the whole unit together with
the timing loop. The clamps that bound the detection latency are proved with the other
safe settings by ``regs_safe`` (see :doc:`regs`).

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Size and engine
   * - ``defect_freeze``
     - ``freeze`` is high on every defective word and on every word that holds a
       post-guard bit (after the j-th clean word exactly while ``4 * (j - 1) < Rs``), falls
       after exactly ``ceil(Rs / 4)`` clean words, and is low when no defect has been seen.
       Rs is counted from the guards of the earlier defects and the words since.
     - full mark line, G free per word up to 63, unbounded (abc pdr)
   * - ``defect_erase``
     - a bit picked by a free input leaves the marking stage erased exactly when it lies in
       ``[first - P, last + G]`` of some defect or ``detect_i`` erased it, and with P and G
       free per word, a bit within the guards of a defect picked by another free input is
       erased
     - mark line cut down to 4 words and 2 clocks, P up to 16, G up to 63, unbounded
       (abc pdr)
   * - ``defect_hyst``
     - the dropout and bright flags, the word test, its near misses and its noise gate follow
       `Defect condition`_ and `Word test`_ word by word, written again in 32-bit arithmetic
       on the envelopes and the samples, the reference follows its rule, G stays at or below
       2^19, a word with a fresh lane is no hit and no near miss and is not flagged by the
       word test, and a raised flag does not fall while its envelope is inside the band
     - ``sw_defect_env`` whole, free samples, valid, soft reset and fields, k-induction
       (depth 8, smtbmc yices)
   * - ``hold_exit``
     - ``freeze`` drives the timing loop's ``hold_req_i`` as at the top, and the lock state
       machine leaves HOLD and HOLD_EXPIRED 6 clocks after clean bit word
       ``ceil(Rs / 4) + 1`` arrives (see :doc:`timing_loop`)
     - ``sw_defect`` and ``sw_timing_loop`` whole, free samples and mode entries, G up to
       63, unbounded (abc pdr)

The falling edge of ``freeze`` is the defect side of the timing loop's HOLD exit bound,
and ``hold_exit`` joins it to the loop side as they are wired at the top level. The
erasure property is checked at full size in simulation, where the testbench compares every
erasure flag with a model that builds the intervals bit by bit rather than with a line.

Tests
-----

The testbench ``dv/units/defect/tb_sw_defect.sv`` reads stimulus and expected files
that ``dv/units/defect/gen_vectors.py`` generates from the cases in
``dv/tests/cases/defect``. The bit words come from the case, and the detect words are the
same words delayed by 15 words plus 8 clocks, as at the top level, with random bits and
some erasures of their own. The generator carries its own implementation of this page,
which builds the erasures bit by bit from the defect intervals, replays every clock
through the project model (``sw_model.defect``) and stops when the two disagree on the
defect state, an erasure flag or ``envelope_mid_o`` in any clock. The testbench compares
every output in every clock. The generator also checks the cases that mark a defect's
first bit (``defect_lanes``, ``defect_latency``, ``defect_short`` and the ``defect_word``
cases): each such bit must be erased from 17 bits ahead of it, the lead that the pre-guard
of 56 leaves over the latency of 39.

========================  ========================================================================
Test                      Case
========================  ========================================================================
``defect_dropout``        a dropout of 500 bits in a random d = 1 signal with bubbles
``defect_bright``         a bright defect, the bottom envelope rising over the level
``defect_sync``           defects starting at every lane and at every word position of a
                          sync-like pattern
``defect_back``           back-to-back defects, one inside the post-guard of the other
``defect_long``           a defect of 5,000 bits, longer than both guards and the hold limit
``defect_guard_max``      the pre-guard at 255 (clamped to 60) and the post-guard at 4095
``defect_reset``          a soft reset in the middle of a defect, and a word right after it
``defect_switch``         mode loads and a tagged word that changes the levels mid-stream
``defect_guard_switch``   the example of `Defects and guards`_, a tagged word that lowers the
                          post-guard from 40 to 16 before a defect that ends inside the guard
                          of the previous one
``defect_noise_band``     a signal faded to about the dropout level with noise, which gives 24
                          short defects without a band and one defect with a band of 96
``defect_lanes``          dropouts starting at each lane at the recommended fields
``defect_latency``        the worst case of `Detection latency and pre-guard`_ for a dropout and
                          a bright defect, seen 35 bits after their first bits, against a
                          pre-guard of 56
``defect_short``          dropouts and bright defects of two and three words at the recommended
                          fields, with and without bubbles, which only the word test sees
``defect_word``           4-bit dropouts at each lane, a lifted sample, jumps onto and off lifted
                          samples within and across words, a lifted pair, a burst of hits 20 words
                          apart that all pass, and near misses that shut the gate until a soft
                          reset opens it
``defect_word_boundary``  a dropout filling exactly one word, 4-bit dropouts of near samples and of
                          quiet samples straddling the word boundary from lanes 1, 2 and 3, a quiet
                          pair across the boundary, and two near samples across it that are not
                          flagged
``defect_word_gate``      hits 12 words apart that all pass, three near misses that shut the gate
                          with probes 30 words apart until it opens, near misses beside each probe
                          that do not count, and deep samples, of which one leaves the gate open
                          and two shut it
``defect_word_reset``     a soft reset under a gate shut by near misses, after which hits pass, and
                          soft resets after a quiet, a near, a jumping and a low word, which the
                          first judged word must not pair with, followed by the same words without
                          a reset, which are flagged
``defect_word_off``       ``DROPOUT_LEVEL`` 128 with samples inside the near band of 8, which gives no
                          defect, and 129, which does, then ``BRIGHT_LEVEL`` 0 against a lifted
                          sample, jumps and a lifted pair, which gives none, and 128, which flags
                          each
``defect_word_flat``      dropouts to a tenth over runs of marks and of spaces at 330, seen by
                          the flat run alone, flat runs across the boundary from lanes 2 and 3, a
                          step of exactly 16 and steps of 15 that leave the low-lying band, the
                          band edge of 56 and steps of 15 on the first judged word after a soft
                          reset,
                          and a dropout to a fifth and a transition in steps of 75 at the
                          recommended level
``defect_word_crossing``  dropouts over long runs of 330 on the archive row with samples 28 to
                          48 from S, in one word, across the boundary from lanes 1 to 3 and with a
                          step of 15, then clean crossings of S that must not be flagged (a fast
                          one, three low-lying samples in steps of 20 and 40, steps of exactly 16,
                          and a step of 16 beside a flat one) and flat samples before a soft reset
``defect_word_hold``      a bright defect lifted by 300 and a dropout to a tenth with a DC step of
                          -100, 500 bits each at the recommended fields, which must end within
                          their post-guard because S held through them
``defect_word_tail``      a bright defect of 500 bits lifted by 300 and followed at once by clean
                          long marks at 250, near the 257 that S would have reached by following
                          the lifted mid-point. S holds at 16, so no clean word after the defect
                          is flagged, where a following S would flag about 20 of the next 36 words.
``defect_word_settle``    words of zeros and ramps from zero after ``rst_ni`` and the soft reset,
                          which give no defect, a fifth word that does not pair with the fourth,
                          and a 4-bit dropout right after the four fresh words
``defect_word_restart``   fresh words of samples at S from lanes 2 and 1 mid-stream, as after a
                          command switch, which give no defect and do not pair with the word
                          after them, and the same words unmarked, which start one defect
``defect_word_train``     36 dropouts to a tenth and lifts of 480, of one to three words and 12 to
                          25 words apart, each flagged from its first word
========================  ========================================================================

At the top level, ``top_defect_short_BD2`` (one 9-bit dropout at bit 9,900),
``top_dropout_short_BD2`` (twenty dropouts of 4 to 23 bits) and ``top_bright_short_BD4``
(twenty bright defects of 4 to 30 bits) run locked streams at 0.5 code with the Viterbi
selected and require no unflagged wrong bit inside a defect.

The RTL matches the project model on every case above with ``+verilator+seed+1`` and
``--seed 1``, checked with a generator whose own implementation follows this page. The
generator in the tree still implements the earlier word test and gate, so ``defect_lanes``,
``defect_latency``, ``defect_noise_band``, ``defect_short`` and the ``defect_word`` cases
other than ``defect_word_hold``, ``defect_word_off`` and ``defect_word_tail`` stop on a
disagreement with the project model until it follows this page (see the known failures).
The other tests pass as they are. The four proofs of the table pass. ``regs_safe`` was not
run again because the registers are unchanged.
