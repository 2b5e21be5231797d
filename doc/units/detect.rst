Threshold detector and RLL corrector
====================================

The threshold detector slices each bit word into NRZ decisions, repairs the decisions that
break the code's minimum run length, and hands the result to two users. The timing loop
gets the decisions with their samples and the zero-crossing value ahead of every bit as
soon as they are final, and the asymmetry unit, the equalizer and the lock-quality check
read the same words. The framer gets the corrected bits with erasure flags through a
word-gated delay line, so they arrive exactly when the Viterbi path would deliver the same
bits and the detector select at the framer input stays a plain multiplexer.

The unit is ``sw_detect`` in ``rtl/detect`` with the file list ``rtl/detect/sw_detect.f``.
Its submodules are ``sw_detect_slicer`` (mid-points, raw decisions and rule A),
``sw_detect_runs`` (rule B) and the generic word-gated delay ``sw_word_delay`` in
``rtl/common``. Their internal word formats are in ``sw_detect_pkg``.

Ports
-----

=====================  ===  ===================  ==================================================
Port                   Dir  Type                 Meaning
=====================  ===  ===================  ==================================================
``clk_i``              in   1                    80 MHz clock
``rst_ni``             in   1                    asynchronous reset, active low
``soft_rst_i``         in   1                    datapath soft reset (``CTRL.DP_RESET``),
                                                 synchronous, level
``mode_ctrl_i``        in   ``mode_ctrl_t``      ``load_active`` and ``switch_now`` are used
``cfg_active_i``       in   ``mode_cfg_t``       active mode entry, fields ``detect.target``,
                                                 ``detect.rll``, ``detect.rll_enable``
``cfg_pending_i``      in   ``mode_cfg_t``       pending mode entry, same fields
``bit_word_i``         in   ``bit_word_t``       limited word from the asymmetry unit
``lock_state_i``       in   ``lock_state_e``     timing loop state, used for the erasure flags
``decision_o``         out  ``decision_word_t``  final decisions and zero crossings for the
                                                 timing loop and the adaptive loops
``detect_o``           out  ``detect_word_t``    corrected bits and erasures for the framer
``rll_corrections_o``  out  3                    number of bits flipped in the word on
                                                 ``decision_o`` (0 when it is not valid)
=====================  ===  ===================  ==================================================

Notation
--------

Bits are numbered by their channel-bit index n. Lane i of a word with index I holds bit
I + i, so bit n + 1 of lane 3 is lane 0 of the next valid word. Bubbles are not bits
and are skipped. All arithmetic is two's complement. ``>>>`` is the arithmetic right
shift.

The slicer function is ``s(x) = 1`` when ``x >= 0`` and ``s(x) = 0`` otherwise, so a
value of exactly zero decides 1. Everywhere below a value "opposes" bit value b when
``s(x) != b``.

Slicing
-------

The samples y[n] arrive with the baseline already removed by :doc:`asym`. The mid-point
between two samples is::

    m[n] = (y[n] + y[n+1]) >>> 1                          (11-bit sum, result fits 10 bits)

The target decides which value a bit is sliced on and which value lies between two bits.
The second column is the decision value v[n], the third is the zero-crossing value z[n]
between bit n and bit n + 1.

===========  ====  ======
Target       v[n]  z[n]
===========  ====  ======
PR(a,b,a)    y[n]  m[n]
PR(a,b,b,a)  m[n]  y[n+1]
===========  ====  ======

The raw decision is ``raw[n] = s(v[n])``. For example, with PR(a,b,b,a) and samples
y = (40, -6, -30, 12), m[0] = 17 and m[1] = -18, so raw[0] = 1 and raw[1] = 0. The value
between them is y[1] = -6.

The timing loop, the baseline loop and the lock-quality check use the same convention.
For two differing decisions at n and n + 1 they take z[n], which the decision word that
holds bit n + 1 carries (see `Zero crossings`_).

RLL correction
--------------

The corrector follows the two rules of the reference paper ("A Robust PRML Read Channel
with Digital Timing Recovery for Multi-Format Optical Disc", ISCAS 2006, section
"RLL-based bit correction"). Rule A runs first on the raw decisions, then rule B runs on
the result. No bit is ever flipped by both rules or twice by one rule. The field ``rll``
gives d (``RLL_D1`` is d = 1, ``RLL_D2`` is d = 2), and a run is legal when it is at
least d + 1 bits long.

**Rule A** flips a pair of equal decisions whose zero-crossing value opposes both. The
pair (n, n+1) qualifies when all of these hold:

- ``rll_enable`` of bit n + 1 is 1 and bit n + 1 is not a fresh bit (see below);
- ``raw[n] == raw[n+1]``;
- ``s(z[n]) != raw[n]``, with z taken from the target of bit n + 1.

Pairs are taken in index order and a pair is skipped when its first bit was already
flipped by the pair before it::

    fa[n] = qualifies(n, n+1) and not fa[n-1]
    a[n]  = raw[n] xor fa[n-1] xor fa[n]

Bit n is marked as flipped by rule A when ``fa[n-1]`` or ``fa[n]`` is set. With
PR(a,b,a) rule A never fires, because the mid-point of two samples of one sign has that
sign. The logic is the same for both targets, and the tests do not expect a rule-A flip
on PR(a,b,a).

**Rule B** walks the bits a[n] in index order and keeps the corrected output stream in
four state variables: the value c of the current run, its length L, the length P of the
run before it (both saturate at 7), and a flag per bit that says whether it has been
flipped by either rule. The current run holds bits n - L to n - 1, so its left neighbour
is bit n - L - 1, the last bit of the previous run. Each new bit x = a[n], with the mode
fields of bit n, takes one step:

1. If bit n is fresh, the stream restarts: c = x, L = 1, P = 0. Nothing is flipped.
2. Otherwise, if x equals c, the run grows: L = L + 1.
3. Otherwise x closes the current run. If ``rll_enable`` is 1 and L < d + 1, the run is
   lengthened by repeating the choice below while L < d + 1:

   - the left neighbour is eligible when P >= d + 2 and it has not been flipped;
   - the right neighbour (bit n itself) is eligible when it has not been flipped;
   - if the left one is eligible and either the right one is not or
     ``|v[left]| < |v[n]|``, the left neighbour is flipped to c, P = P - 1 and L = L + 1;
   - otherwise, if the right one is eligible, bit n is flipped to c and L = L + 1. Bit
     n now belongs to the current run, so the step ends here without closing it;
   - otherwise the run stays short and the choice ends.

   If bit n was not flipped, the run closes: P = L, c = x, L = 1.

The magnitudes are 10-bit unsigned (``|-512|`` is 512). A tie between the two sides
flips the right neighbour. The rule P >= d + 2 keeps a left flip from shortening the
previous run below d + 1. A right flip shortens the run that follows, and that run is
repaired in turn when it closes.

For d = 2 a run of one needs two flips, and the choice above simply runs twice. The
first flip goes to the side with the smaller magnitude. If that was the left side, the
second compares the next bit to the left (eligible only while P is still at least 4)
with bit n again. If it was the right side, bit n has joined the run and the second flip
is made when the next differing bit closes the run of two. For example, with d = 2 and a
long run of zeros before it, the stream ``0 0 0 0 1 0 0 0`` with magnitudes
``(90, 80, 70, 60, 20, 10, 50, 80)`` first flips bit 5 (10 is below 60), making
``1 1`` at bits 4 and 5. Bit 6 closes that run of two, and 60 at bit 3 is compared with 50
at bit 6, so bit 6 is flipped and the result is ``0 0 0 0 1 1 1 0``.

A short run can survive only when neither neighbour is eligible. With PR(a,b,a), where
rule A never fires, the right neighbour is always eligible, so every run of the corrected
stream after the first is legal. With PR(a,b,b,a) a short run can remain only where the
bit that closes it was flipped by rule A.

With ``rll_enable`` = 0 no bit is flipped and the corrected bits equal the raw bits. The
run state is still kept, so the corrector continues cleanly when a later bit enables it.

Fresh bits and mode switches
----------------------------

A fresh bit starts the corrector afresh: no rule-A pair ends on it and rule B restarts
on it, so no rule ever reaches across it. Two bits are fresh: the first bit after
``rst_ni`` or ``soft_rst_i`` ends, and bit B of a frame-boundary switch. A short run
that ends right before a fresh bit is not corrected.

The unit holds a working copy of ``target``, ``rll`` and ``rll_enable``. It loads from
the active entry on ``load_active``, from the pending entry on ``switch_now``, and from
the pending entry when a valid word with ``tag.active`` arrives. Every bit carries the
fields it was sliced with. In the tagged word the lanes below ``tag.lane`` use the old
copy, and lane ``tag.lane`` (bit B) and the lanes after it use the pending entry. A load
on ``load_active`` or ``switch_now`` applies to words that arrive in later clocks. If
several loads meet in one clock, ``load_active`` wins over ``switch_now``, which wins
over the tag.

Each rule uses the fields of one bit: the slice of bit n uses the target of bit n, the
pair (n, n+1) uses the target and ``rll_enable`` of bit n + 1, and the rule-B step of
bit n uses d and ``rll_enable`` of bit n.

Zero crossings
--------------

Every decision word carries the zero-crossing value ahead of each of its bits, so that its
users need neither the mid-points nor the target. Lane i of the word that holds bit n
carries z[n - 1], the value between bit n - 1 and bit n:

===========  ==================================================================
Target       ``crossing[i]``
===========  ==================================================================
PR(a,b,a)    m[n - 1], the mid-point of lane i - 1, or for lane 0 the mid-point
             of lane 3 of the previous valid decision word
PR(a,b,b,a)  y[n], the same value as ``sample[i]``
===========  ==================================================================

So on PR(a,b,a) the value between lane 3 of word k and lane 0 of word k + 1 travels in
word k + 1, one word after the samples it is formed from. The unit keeps the lane-3
mid-point of the last valid word on ``decision_o`` for it. After ``rst_ni`` or a soft
reset that register is 0, so the first word after a reset carries 0 in lane 0 on
PR(a,b,a). Its users count no transition into lane 0 of that word, because they have no
bit before it.

The target of the crossings is the target of the entry that the word belongs to, taken
as a whole word. The unit keeps a decision-side copy of ``target`` for it, which loads the
active entry in a clock with ``load_active``, and the pending entry in a clock with
``switch_now`` or with a valid word carrying ``tag.active`` on ``decision_o``. The copy
applies from the word on ``decision_o`` in that clock on, and it is PR(a,b,a) after a
reset. It loads exactly as the timing loop's working copy does, so the two agree on every
word that the loop measures. It differs from the targets the bits were sliced with in
two places: in the tagged word, whose lanes before bit B were sliced on the old target,
and in the two words still in the unit at a command switch. The timing loop gives the
tagged word no phase error, because the word is blank there, and a rule-A pair always
takes z from the slicing target of its second bit.

For example, with PR(a,b,a), the first word after a reset with y = (10, 30, -10, 50) and
the next word with y[0] = -70, the first word carries ``crossing`` = (0, 20, 10, 20). Its
lane-3 mid-point is (50 - 70) >>> 1 = -10, so the next word carries -10 in lane 0.

Outputs and erasures
--------------------

A bit is final once three later bits have taken their rule-B step, and rule A needs the
samples of two bits beyond the pair. The unit therefore emits a word on ``decision_o``
when two more valid words have arrived after it.

================================  ==============================
Field of ``decision_o``           Value for the bit in lane i
================================  ==============================
``index``, ``defect``, ``tag``    as in the bit word
``sample[i]``                     y[n]
``crossing[i]``                   z[n - 1] (see `Zero crossings`_)
``raw[i]``                        raw[n]
``bits[i]``                       corrected bit
``corrected[i]``                  ``raw[i] xor bits[i]``
================================  ==============================

Every field of ``decision_o`` is a register except ``crossing``, which is selected in the
clock of the word from the registered mid-points and samples by the decision-side copy,
so a load in that clock already applies to it.

The word for the framer is formed in the clock in which the word is on ``decision_o``::

    erase[i] = defect[i] or (lock_state_i != LOCK_TRACK)

where ``lock_state_i`` is the value at the port in that same clock. ``detect_o`` carries
``index``, ``bits``, ``erase`` and ``tag`` of the word.

Latency
-------

A latency of n words plus c clocks means that the output for input word k is valid c
clocks after the clock in which input word k + n arrived.

========================================================================  =====  ======
Path                                                                      Words  Clocks
========================================================================  =====  ======
``bit_word_i`` to ``decision_o`` and ``rll_corrections_o``                2      2
``bit_word_i`` to ``detect_o`` (``VIT_PATH_WORDS``, ``VIT_PATH_CLOCKS``)  14     6
``decision_o`` to ``detect_o`` (delay line)                               12     4
========================================================================  =====  ======

A word on ``bit_word_i`` is accepted in every clock in which ``valid`` is high and
``soft_rst_i`` is low. Bubbles advance nothing. After a reset nothing appears on
``decision_o`` until the third word has arrived, and nothing on ``detect_o`` until the
fifteenth, because the delay line starts empty. Output words are never lost or
reordered.

Reset
-----

``rst_ni`` and ``soft_rst_i`` return every register to its reset state: the working copy
is PR(a,b,a), d = 1 and ``rll_enable`` = 0, the decision-side copy is PR(a,b,a), the
lane-3 mid-point is 0, the pipeline and the delay line are empty, and the next bit is
fresh. Words presented while ``soft_rst_i`` is high are ignored.
Words already in the pipeline or delay line are dropped and never appear at an output.
Note that the outputs are registers, so a word already on ``decision_o`` or ``detect_o``
in the clock in which ``soft_rst_i`` is high is still presented in that clock. A word on
``decision_o`` in that clock does not enter the delay line. ``rst_ni`` clears the
outputs at once.

Implementation
--------------

The slicer registers y of the word before the newest one. When word k + 1 arrives, it
computes m, raw, rule A and the magnitudes for word k, and registers them. One clock
later ``sw_detect_runs`` takes the rule-B steps of word k over an eight-bit window that
also holds word k - 1, which is still pending. Word k - 1 is then final and is
registered on ``decision_o``. The left neighbour of bit n can only be bit n - 2 or
bit n - 3, so the eight magnitude comparisons the walk can need are formed in parallel
ahead of it, and the four-step walk itself is only selection logic.

``sw_detect_runs`` registers the PR(a,b,a) crossings with the word, the mid-points of
lanes 0 to 2 and the lane-3 mid-point of the word before, and keeps the lane-3 mid-point of
every word it registers as valid. ``sw_detect`` keeps the decision-side copy and replaces
the crossings by the samples on PR(a,b,b,a). That select is the only logic between the
registers and the users of ``decision_o``.

Verification
------------

Two proofs run under ``make formal``. Their properties are also written as concurrent
assertions in ``sw_detect_runs``, ``sw_detect`` and ``sw_word_delay``, so every unit test
checks them as well.

.. list-table::
   :header-rows: 1

   * - Proof
     - Depth
     - Property
   * - ``detect_runs``
     - unbounded (PDR)
     - With a fixed mode and ``rll_enable`` = 1, every run after the first is legal for
       PR(a,b,a), and for either target a short run is closed by a flipped bit. With
       ``rll_enable`` = 0 the corrected bits equal the raw bits.
   * - ``detect_delay``
     - unbounded (PDR), at 4 words and 3 clocks
     - ``sw_word_delay`` delivers every word once, in order, exactly WORDS words plus
       CLOCKS clocks after it entered, and never holds more than WORDS + CLOCKS words.

The unit tests are file driven. ``dv/units/detect/gen_vectors.py`` expands a case from
``dv/tests/cases/detect`` into one stimulus line and one expected line per clock, and
the testbench compares every output in every clock (data fields only while ``valid`` is
high). The expected decisions come from the bit-true model
(``dv/model/sw_model/detect.py``). The generator also holds its own implementation of
this page and stops when the two disagree on any decision word.

======================  ======================================================================
Test                    Case
======================  ======================================================================
``detect_straddle_d1``  runs of one at and across word boundaries, d = 1, PR(a,b,a)
``detect_straddle_d2``  runs of one and two across word boundaries, d = 2, PR(a,b,b,a)
``detect_rule_a``       rule-A pairs, a pair across a boundary and a chain of qualifying pairs
``detect_rules``        noisy short-run streams for both targets and both d, correction on and
                        off
``detect_switch``       frame-boundary switches at every tag lane, then a command switch
``detect_reset``        soft reset and ``rst_ni`` under traffic with bubbles, a word right
                        after each
``detect_bubbles``      delay-line latency with random bubbles, lock-state erasures, defects,
                        and a baseline that the testbench subtracts before the detector
``detect_long``         1,200 words with bubbles, switches, a lock change and a soft reset
======================  ======================================================================

Every test above passes with ``+verilator+seed+1``, and both proofs pass. The vectors
come from the case files and ``--seed 1``.
