Adaptive equalizer
==================

The adaptive equalizer shapes the baseline-corrected bit word into the partial response
that the Viterbi detector expects. It is an 11-tap FIR filter on the bit-rate samples,
four lanes wide, so it holds 44 multipliers. Its taps adapt by LMS with power-of-two
updates, as in the reference paper ("A Robust PRML Read Channel with Digital Timing
Recovery for Multi-Format Optical Disc", ISCAS 2006, section "Adaptive equalizer"). The
reference for the error is built from the RLL-corrected threshold decisions and the
mode's target, the error is quantized to a signed power of two, and each tap update is
then a shift of the tap's input sample. Freeze and leak controls keep the taps sane
through defects and long runs without adaptation. The lock-quality check reads the
unquantized error of every word, and when the mean square of that error fails it sends a
re-init that puts the taps back to their initial values at a given bit index.

The unit is ``sw_adeq`` in ``rtl/adeq`` with the file list ``rtl/adeq/sw_adeq.f``. Its
submodules are ``sw_adeq_fir`` (input history and filter), ``sw_adeq_error`` (reference
and error quantizer) and ``sw_adeq_update`` (update queue, gradient, leak and the tap
registers). Their internal formats are in ``sw_adeq_pkg``.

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
     - active entry, fields ``eq`` and ``detect.target``, ``detect.level_a``,
       ``detect.level_b``
   * - ``cfg_pending_i``
     - in
     - ``mode_cfg_t``
     - pending entry, same fields
   * - ``adapt_ctrl_i``
     - in
     - ``adapt_ctrl_t``
     - ``taps`` (``ADAPT_CTRL.TAP_FREEZE``) is used
   * - ``defect_i``
     - in
     - ``defect_state_t``
     - ``freeze`` is used
   * - ``bit_word_i``
     - in
     - ``bit_word_t``
     - baseline-corrected word from the asymmetry unit
   * - ``decision_i``
     - in
     - ``decision_word_t``
     - undelayed decision word of the threshold detector, ``valid`` and ``bits`` are used
       (``index`` is checked by an assertion)
   * - ``reinit_i``
     - in
     - ``adapt_reinit_t``
     - re-init request of the lock-quality check, ``valid``, ``taps`` and ``index`` are used
   * - ``eq_word_o``
     - out
     - ``bit_word_t``
     - equalized word for the Viterbi detector
   * - ``error_o``
     - out
     - ``detector_error_t``
     - LMS error of every output word for the lock-quality check
   * - ``tap_o``
     - out
     - ``EQ_TAPS`` x ``EQ_TAP_W``, signed
     - the taps in use, read as ``EQ_TAP0`` to ``EQ_TAP10``

Notation
--------

Input words are numbered j = 0, 1, 2 and so on in order of arrival, counting valid words
only, from the latest ``rst_ni`` or ``soft_rst_i``. Lane l of word j holds sample
x[n] with n = 4j + l, and its output sample is y[n]. Samples before the first word after
a reset are zero (x[n] = 0 for n < 0). ``>>>`` is the arithmetic right shift, "rounded"
means half an LSB of the result is added before the shift (round half up), and
``clamp(v, lo, hi)`` saturates. A word is said to arrive in the clock in which it is on
``bit_word_i`` with ``valid`` high while ``soft_rst_i`` is low.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Format
   * - Input sample x
     - 10
     - ``sample_t``, sample LSBs
   * - ``TAP_INIT``
     - 10
     - two's complement, 8 fractional bits (256 is 1.0, range -2.0 to 1.996)
   * - Tap c (``tap_o``, ``EQ_TAPk``)
     - 16 (``EQ_TAP_W``)
     - two's complement, 14 fractional bits (16384 is 1.0, range -2.0 to 1.99994)
   * - Filter coefficient C
     - 12
     - ``c >>> 4``, that is bits 15:4 of the tap, 10 fractional bits
   * - Product, accumulator
     - 22, 25
     - exact
   * - Output sample y
     - 10
     - ``sample_t``, sample LSBs, the units of ``LEVEL_A`` and ``LEVEL_B``
   * - Reference r
     - 12
     - two's complement, sample LSBs
   * - Error e
     - 13
     - two's complement, sample LSBs
   * - Gradient sum S
     - 24
     - exact, in tap LSBs before the step shift
   * - Leak difference
     - 18
     - exact

A tap initial value enters the tap register as ``64 * TAP_INIT``, so an initial value
is exactly representable and the coefficient the filter sees is ``4 * TAP_INIT``.

The filter
----------

Tap k multiplies the sample k bits older than the output's own bit::

    acc[n] = sum over k = 0 .. 10 of C_k(j) * x[n - k]
    y[n]   = clamp((acc[n] + 512) >>> 10, -512, 511)

where C_k(j) is bits 15:4 of tap k as used for word j (see `Tap sets`_). The filter
keeps the last ten samples across words, mode loads and bubbles, and clears them only at a
reset. With the identity taps (``TAP_INIT`` 256 on tap 5 and 0 elsewhere) the output is
the input delayed by five bits, y[n] = x[n - 5].

Tap 5 is the cursor. The filter is causal, so with the taps centred on tap 5 the output
sample y[n] represents the channel around bit n - 5. The reference below is aligned to
that cursor.

The equalized word carries the ``valid``, ``index``, ``defect`` and ``tag`` of its input
word unchanged, with ``sample[l]`` = y[4j + l]. Note that the samples of the word with
index I belong to bits I - 4 to I - 1 in the sense of the target (next section), which
the Viterbi detector takes into account.

The reference
-------------

The reference is built from the corrected threshold decisions, the field ``bits`` of the
decision word (``raw`` xor ``corrected``). Let q[n] be the corrected decision of bit n and
s[n] = 2 q[n] - 1, so a decided 1 counts as +1 and a decided 0 as -1. With a = ``LEVEL_A``
and b = ``LEVEL_B`` of the working copy (unsigned):

.. list-table::
   :header-rows: 1

   * - Target
     - Reference r[n] for output sample y[n]
     - Range
   * - PR(a,b,b,a)
     - ``a * (s[n-7] + s[n-4]) + b * (s[n-6] + s[n-5])``
     - -(2a + 2b) to 2a + 2b
   * - PR(a,b,a)
     - ``a * (s[n-6] + s[n-4]) + b * s[n-5]``
     - -(2a + b) to 2a + b

These follow the phase conventions of the threshold detector page. For PR(a,b,a) samples
sit on bit centres, so sample x[n - 5], the cursor, is the centre of bit n - 5 and the
response is centred on it. For PR(a,b,b,a) samples sit on cell edges, and x[n - 5] lies
between bits n - 6 and n - 5, so the response is centred on that edge. In both cases the
newest bit of the reference is bit n - 4. The Viterbi branch for output sample y[n]
therefore spans bits n - 7 to n - 4, and PR(a,b,a) uses its last three.

For example, with PR(a,b,b,a), a = 60, b = 150 and decisions ``... 0 1 1 1 ...`` at
bits n - 7 to n - 4, r[n] = 60 * (-1 + 1) + 150 * (1 + 1) = 300.

The error and its quantizer
---------------------------

The error of output sample y[n] is ``e[n] = y[n] - r[n]``. Each lane of an output word
gives one quantized error, a sign g and an exponent p:

- the lane is idle (g = 0) when e[n] = 0, when the lane's ``defect`` flag is set in the
  word, or when the word does not adapt (see `Mode loads and resets`_);
- otherwise p = floor(log2 ``|e[n]|``), from 0 to 11, and g = -1 when e[n] > 0 and g = +1 when
  e[n] < 0, so the update moves against the error.

For example, e = 37 gives g = -1 and p = 5, and e = -1 gives g = +1 and p = 0.

The update
----------

The gradient of output word j for tap k sums the four lanes exactly, each a shift of the
sample that tap k multiplied for that lane::

    S_k(j) = sum over l = 0 .. 3 of g_l * (x[4j + l - k] << p_l)

It is scaled by the step ``MU_SHIFT`` (mu) of the working copy with rounding::

    D_k(j) = S_k(j)                                   when mu = 0
    D_k(j) = (S_k(j) + 2^(mu - 1)) >>> mu             when mu >= 1

The magnitude of S is at most 2^22, so for mu of 24 or more the step is always zero.

The leak pulls each tap towards 64 times its initial value, at the rate ``LEAK_SHIFT``
(lk) of the working copy::

    L_k = 0                                                 when lk = 0
    L_k = (64 * TAP_INIT_k - c_k + 2^(lk - 1)) >>> lk       when lk >= 1

where c_k is the tap register as it is before the update. With lk = 0 the leak is off.

At the arrival of input word m the taps are updated once, in this order of priority:

1. A load in that clock (``load_active``, ``switch_now`` or a tagged word) sets every
   tap to ``64 * TAP_INIT`` of the copy it loads (see `Mode loads and resets`_).
2. Otherwise, a re-init applied to word m sets every tap to ``64 * TAP_INIT`` of the
   working copy (see `Taps re-init`_).
3. Otherwise, when ``adapt_ctrl_i.taps`` or ``defect_i.freeze`` is high in that clock, no
   tap changes. The step that was due is discarded, not postponed.
4. Otherwise every tap takes ``c_k = clamp(c_k + D_k(m - 7) + L_k, -32768, 32767)``, where
   D(m - 7) is the step of output word m - 7, or zero when that word gave no step.

Apart from these and a reset the taps never change. They saturate and never wrap: a tap moves in the
direction of the sum ``D + L`` or stays at its limit.

Update delay
~~~~~~~~~~~~

The error of output word j is applied at the arrival of input word j + 7, and word j + 8
is the first word filtered with it. This delay of 8 words is fixed and does not depend
on bubbles. It comes from the decisions, which reach the unit 2 words and 2 clocks after
the samples, and from the two pipeline stages of the update (see `Implementation`_).

Tap sets
~~~~~~~~

Input word j is filtered with the taps as they are in the clock in which it arrives,
before that clock's update or load, with two exceptions. A word carrying a switch tag is
filtered with ``64 * TAP_INIT`` of the pending entry, and otherwise a word to which a
re-init is applied is filtered with ``64 * TAP_INIT`` of the working copy. So the update
made at the arrival of word m is first seen by word m + 1.

Mode loads and resets
---------------------

The unit holds a working copy of ``MU_SHIFT``, ``LEAK_SHIFT``, ``TAP_INIT``, ``TARGET``,
``LEVEL_A`` and ``LEVEL_B``. It loads from the active entry on ``load_active``, from the
pending entry on ``switch_now``, and from the pending entry when a word with
``tag.active`` arrives. A frame-boundary switch applies to the whole tagged word: every
lane of it uses the new taps. A load on ``load_active`` or ``switch_now`` applies to
words that arrive in later clocks, so a word arriving in the same clock uses the old
taps. If several loads meet in one clock, ``load_active`` wins over ``switch_now``, which
wins over the tag. The tagged word is still filtered with the pending entry's initial
taps in that case.

Every load also restarts the adaptation:

- the taps are set to the loaded initial values (above);
- every step not yet applied is discarded;
- output words arrived before the load, and the first three words of the new copy, give
  no error. If word k is the first word of the new copy (the tagged word, or the first
  word to arrive after a ``load_active`` or ``switch_now``), then word j adapts when
  j >= k + 3.

So after a load at word k the first step comes from output word k + 3 and reaches the
taps at the arrival of word k + 10. Until then only the leak moves the taps. The first
three words are left out because their filter window and their reference still reach
across the switch.

``rst_ni`` and ``soft_rst_i`` return every register to its reset state: the working copy
and every tap are zero, the filter history and the update pipeline are empty, and word
numbering restarts. ``rst_ni`` is asynchronous and acts at once, so in every clock in
which it is low ``tap_o`` reads zero and ``eq_word_o`` is a bubble. The registers raise
``load_active`` in the clock after either reset ends, which loads the taps from the
active entry, and adaptation starts again at word 3.
Words presented while ``soft_rst_i`` is high are ignored. The output is a register, so a
word already on ``eq_word_o`` when ``soft_rst_i`` rises is still presented in that clock,
and from the next clock the output is bubbles until the first new word comes through.

Taps re-init
------------

The lock-quality check asks for new taps by sending ``reinit_i`` with ``valid`` and
``taps`` high and a bit index X. The unit keeps the request pending and applies it to the
first word that arrives in a later clock and whose index i has ``sd(i, X) >= 0``, where
``sd(a, b)`` is ``(a - b) mod 2^16`` read as a 16-bit two's complement number, as on the
framer page. Applying it to word k does exactly what a tagged word does, except that the
working copy stays as it is:

- word k is filtered with ``64 * TAP_INIT`` of the working copy, and the taps are set to
  that value in the same clock instead of being updated;
- every step not yet applied is discarded, and word k counts as the first word of a new
  copy, so word j adapts again from j >= k + 3 and its first step reaches the taps at the
  arrival of word k + 10.

The request is then no longer pending. The rules for the request itself are these:

- A request on ``reinit_i`` in clock t is pending from clock t + 1, so it never applies to
  the word that arrives with it.
- A new request (``valid`` high) replaces a pending one. The taps flags are ORed and the
  new index is kept. A request without ``taps`` is therefore ignored when nothing is
  pending, but it moves the index of a pending one. If the pending request is applied in
  the clock in which the new one arrives, only the new one is pending afterwards.
- ``rst_ni``, ``soft_rst_i`` and ``switch_now`` clear a pending request, and a request
  that arrives together with one of them is dropped.
- No request is applied to a word that arrives with ``load_active`` or ``switch_now``. With
  ``load_active`` the request stays pending for the following words. A tagged word can
  take a request, and since the tag loads the pending entry first, the taps are then the
  new working copy's initial values either way.
- Freeze does not hold a re-init back, just as it does not hold a load back.

For example, let the words carry indices 400, 404, 408 and so on, one word every two
clocks. The check sends a request with ``taps`` and X = 420 while word 404 arrives. Words
408, 412 and 416 have ``sd(i, 420) < 0`` and are filtered and update the taps as usual.
Word 420 is filtered with the initial taps and the taps take them in its clock. Words 420,
424 and 428 give no error, word 432 is the first to give a step, and that step reaches
the taps at the arrival of word 460. Had the check sent X = 380 instead, word 408 would
have taken the request, since it is the first word after the request. Had a request with
only ``baseline`` and X = 440 followed while the first was pending, the taps would have
reloaded at word 440.

Error export
------------

``error_o`` carries one word for every output word j, so the lock-quality check sees the
LMS error of every word at the output rate. The error of lane l is
``e[n] = y[n] - r[n]`` with n = 4j + l, as defined above and before the quantizer,
saturated to ``clamp(e, -1024, 1023)`` (``ERROR_W`` = 11 bits). ``used[l]`` is high
exactly when lane l would feed the update. That is the case when word j adapts (it is
not among the first three words of a new copy or re-init), no load or re-init happens in
any clock after its arrival up to and including the clock in which output word j + 1 is
presented, and the lane's ``defect`` flag is clear. Lanes with a zero error are used.
``error[l]`` is zero where ``used[l]`` is low.

``index`` is the lane-0 index of output word j minus 4, with wrap. The reference of
y[n] ends on bit n - 4, so ``error[l]`` belongs to bit ``index + l`` in the same sense in
which the Viterbi detector reads the word. A word whose ``used`` mask is zero is still
sent with ``valid`` high.

The error of output word j is on ``error_o`` in the clock after output word j + 1 is
presented on ``eq_word_o``, that is 1 word plus 1 clock after its own output word. The
error of the last word before a gap waits for the next word. The error word of output
word j is sent only when output word j + 1 is presented in a clock in which ``soft_rst_i``
is low and no reset came between the two words. ``error_o`` is a bubble in every clock in which ``rst_ni`` is low and in the clock after
each clock of ``soft_rst_i``.

Decision alignment
------------------

The unit relies on the latency of the threshold detector: the decision word of input word
j is on ``decision_i`` exactly 2 clocks after input word j + 2 arrived, with the same
``index``. An assertion checks this in every simulation. After a reset the first
decision word is that of word 0, and none is expected before it.

Latency
-------

.. list-table::
   :header-rows: 1

   * - Path
     - Words
     - Clocks
   * - ``bit_word_i`` to ``eq_word_o`` (``EQ_LAT_WORDS``, ``EQ_LAT_CLOCKS``)
     - 0
     - 4
   * - Error of output word j to the taps (the update delay)
     - 7
     - 1
   * - ``eq_word_o`` of word j to its error on ``error_o``
     - 1
     - 1

The output for input word j is valid 4 clocks after the clock in which it arrived, and
bubbles pass as bubbles. Output words are never lost or reordered. ``tap_o`` is the tap
register itself, so ``EQ_TAPk`` reads the value after the last update.

Recommended settings
--------------------

Every row of the mode tables uses ``MU_SHIFT`` 10, ``LEAK_SHIFT`` 16 and the identity as
``TAP_INIT`` (centre tap 256). ``MU_SHIFT`` must be at least 7. With a larger step the
taps run to their limits within the first frames, and the Viterbi detector then gives
almost every bit wrong without an erasure, because the timing loop stays in TRACK on the
threshold decisions. We measured this on the model with the Viterbi detector selected,
on the ``vit_noisy`` stream (24 dB, seed 42, 20,000 bits):

.. list-table:: ``MU_SHIFT`` on the model, unflagged bit errors
   :header-rows: 1

   * - ``MU_SHIFT``
     - BD2
     - DVD4
   * - 3 to 5
     - 18,895
     - about 18,400
   * - 6
     - 3,438
     - 3,680
   * - 7 to 16
     - 0
     - 0

Values above 16 were not swept. Note that the step shrinks by half with each increment,
so a large ``MU_SHIFT`` converges slowly, and from 24 on the taps never move.

Implementation
--------------

The filter runs four clocked stages: input history and coefficient register, 44 products
(10 x 12 bits), two partial sums per lane, and the final sum with rounding and
saturation. The coefficient register loads only when a word arrives, so the taps each
word is filtered with depend on the word count alone, although the error side runs four
clocks behind the input.

The error is formed when output word j + 1 leaves the filter. In that clock the unit
holds y of word j, and the decision words of input words j - 1 and j - 2, which it
delays by 2 clocks to meet the output. The quantized error (sign, zero flag and
exponent per lane) goes into a queue of six entries. An entry is popped from the queue at
the arrival of every input word from word 6 on, which returns the error of output word
m - 6 at the arrival of word m, because the output side runs 4 clocks behind the input
side and the queue holds at most five errors. The queue is a shift register whose
oldest entry sits at a fixed place, so the gradient starts from a register and not from
a read multiplexer. The gradient sum is registered at that arrival, and the taps take it
at the next one. The queue never flushes at a load or re-init, because these only clear
the error flags of its entries, so push and pop stay in step by construction.

Each negative lane term of the gradient is added inverted, and the carries that complete
the negations are added once per word, so each tap sum is a single carry-save tree. The
rounding half of the step and the leak terms that depend only on the working copy are
registered from the working copy. The leak is then split as::

    (T - c) >>> lk = (T >>> lk) - (c >>> lk) - borrow,   T = 64 * TAP_INIT + 2^(lk - 1)

where the borrow is 1 when the low lk bits of T are below those of c. This leaves one
carry chain in the one-clock tap loop. The split is exact, so it does not change the
formula of `The update`_.

The constants T >>> lk, the low bits of T and the rounding half are computed in every
clock from the registered working copy, so they are right from the second clock after a
load on. Because they never come from the entry being loaded, no shifter can be shared
between a load and the tap update, which would put the load strobe and the table fields
in front of the tap loop. In the clock right after a load the constants
are stale, so the unit holds the taps and clears the registered gradient in that clock.
Both are exact and leave the formula of `The update`_ as it is, because the first
update after any load is zero. Its step comes from an error that the load has idled,
so D = (half) >>> mu = 0. Its taps sit on ``64 * TAP_INIT``, so
L = 2^(lk - 1) >>> lk = 0. The first word that sees the new constants is the first word
arriving two or more clocks after the load, and it gets the same taps and the same
output as before the change. A re-init leaves the working copy alone, so its constants
are never stale.

Synthesis and placement
~~~~~~~~~~~~~~~~~~~~~~~

``make synth-place PLACE_UNITS=sw_adeq`` takes the unit through the flow's placement
and ``repair_timing`` and times it at the slow corner with placement parasitics:

.. list-table::
   :header-rows: 1

   * - Stage
     - Cells
     - Setup slack
   * - after placement (``3_5_place_dp``)
     - 86,368
     - +0.540 ns
   * - after ``repair_timing`` (``3_6_place_repair_timing``)
     - 86,368
     - +0.501 ns

Hold slack is +0.327 ns against the ideal clock. The worst path runs from the working
copy's ``MU_SHIFT`` through the step shift by mu and the tap adder into a tap
register, so it lies inside the tap loop and not on a load. No shifter of the update is
shared with anything that a load drives. Before placement, ``make synth-units`` gives
155,144 cells and a setup slack of -7.659 ns after the floorplan repair, on the same
path, because the working copy's ``MU_SHIFT`` drives 283 loads that are not yet buffered.

Verification
------------

Three proofs run under ``make formal``. Each property is also a concurrent assertion in the
RTL (named in the table), so every unit test checks it too.

.. list-table::
   :header-rows: 1

   * - Proof
     - Depth
     - Property
     - Assertions
   * - ``adeq_taps``
     - unbounded (k-induction)
     - On ``sw_adeq_update`` with free inputs: after an unfrozen update each tap moves in
       the direction of its increment or stays at a limit, so it never wraps; a clock
       without a word, with freeze or right after a load changes no tap; a load or re-init
       sets ``64 * TAP_INIT``; a soft reset sets zero.
     - ``tap_moves_with_increment``, ``frozen_taps_hold``, ``load_sets_initial_taps``,
       ``soft_reset_clears_taps``
   * - ``adeq_reinit``
     - unbounded (k-induction)
     - On the whole unit with free inputs, against a request and working copy kept from the
       ports alone: a re-init is applied exactly at the word the rules of `Taps re-init`_
       give, so never to a word with ``sd(i, X) < 0``, and in the next clock every tap is
       ``64 * TAP_INIT`` of the working copy.
     - ``reinit_never_early``, ``reinit_sets_initial_taps``
   * - ``adeq_queue``
     - unbounded (PDR)
     - On the whole unit with free inputs: ``eq_word_o.valid`` is the input valid exactly
       4 clocks late, cleared by a soft reset; the error queue never holds more than five
       errors and every pop finds one.
     - ``latency_exact``, ``queue_never_overfills``, ``pop_finds_error``

The unit tests are file driven. ``dv/units/adeq/gen_vectors.py`` expands a case from
``dv/tests/cases/adeq`` into one stimulus line and one expected line per clock, and the
testbench compares the output word (data fields while ``valid`` is high), all eleven taps
and the error word (data fields while ``valid`` is high) in every clock. The generator
holds its own implementation of this page, which gives the expected lines. The bit-true
model (``dv/model/sw_model/adeq.py``) has neither ``reinit_i`` nor ``error_o`` yet, so
for every case without a re-init the generator also runs the model and stops when its
output words or taps differ from the local ones in any clock. The re-init case is checked
against the local implementation only. Its channel is a random NRZ stream with
runs of 2 to 7 bits through a short pulse response sampled on the target's phase, with
Gaussian noise, and the decision words carry the transmitted bits at the latency given in
`Decision alignment`_. A convergence case stops unless the mean squared error of the last
fifth of its errors is at least four times below that of the first fifth.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``adeq_converge_aba``
     - PR(a,b,a) from identity taps on a channel with a post-cursor echo, 3,000 words
   * - ``adeq_converge_abba``
     - the same for PR(a,b,b,a) on an edge-sampled channel
   * - ``adeq_freeze_leak``
     - ``TAP_FREEZE`` under traffic, random defect freezes, every lane flagged so that only
       the leak acts, then partial defect flags
   * - ``adeq_limits``
     - initial taps and levels at their limits, ``MU_SHIFT`` 0 to 3 driving taps to
       saturation, full-scale samples, ``MU_SHIFT`` and ``LEAK_SHIFT`` at 31
   * - ``adeq_bubbles``
     - dense words, 50 % and 90 % bubbles, long gaps, an index that wraps
   * - ``adeq_reset``
     - soft reset and ``rst_ni`` under traffic, a word and a load in the first clock after
       each
   * - ``adeq_switch``
     - frame-boundary switches at every tag lane between both targets, command switches,
       loads meeting a tagged word
   * - ``adeq_long``
     - 3,350 words mixing all of the above
   * - ``adeq_reinit``
     - re-init requests across the index wrap, with a passed index, without ``taps``,
       replaced, cleared by ``switch_now`` and soft reset, meeting ``load_active``,
       ``switch_now``, a tag, another request and freeze, with dense words and long
       bubbles (14 re-inits applied with ``--seed 1``)

With ``--seed 1`` all nine tests pass (``make test-adeq_<name>``), and the three proofs
pass under ``dv/scripts/run_formal.sh dv/formal/adeq/*.sby`` in a few seconds each.
