Adaptive Viterbi detector and detector select
=============================================

The Viterbi detector decides NRZ bits from the equalized word by maximum-likelihood
sequence detection on a six-state trellis. One trellis and one table of ten reference
levels serve both targets: PR(a,b,b,a) compares each sample with a level that depends on
four bits, and PR(a,b,a) simply programs the levels so that only the last three of them
matter. Four trellis steps are merged into one per word, the path metrics are kept modulo
2^17, and a register-exchange survivor memory of 48 steps delivers each decided word
exactly ``VIT_LAT_WORDS`` words plus ``VIT_LAT_CLOCKS`` clocks after its equalized word,
so that it meets the threshold copy of the same word at the detector select. The levels
follow the channel: each decided branch compares its level with the matching equalizer
output and moves the level by one LSB when the accumulated error crosses a threshold. A
re-init request from the lock-quality check returns the levels to the values of the last
mode load.

The unit is ``sw_viterbi`` in ``rtl/viterbi`` with the file list ``rtl/viterbi/sw_viterbi.f``.
Its submodules are ``sw_vit_branch`` (errors and branch metrics), ``sw_vit_merge``
(four-step metrics and parallel paths), ``sw_vit_acs`` (add, compare, select and the
survivor memory), ``sw_vit_readout`` (best state, decided word and margin) and
``sw_vit_levels`` (level table and adaptation) and ``sw_vit_reinit`` (the
pending re-init request). Shared types and the trellis tables are in
``sw_vit_pkg``. The detector select ``sw_detect_select`` is in ``rtl/top``.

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
     - active entry, fields ``detect.target``, ``detect.level_a``, ``detect.level_b``,
       ``vit.threshold``
   * - ``cfg_pending_i``
     - in
     - ``mode_cfg_t``
     - pending entry, same fields
   * - ``adapt_ctrl_i``
     - in
     - ``adapt_ctrl_t``
     - ``levels`` freezes the level adaptation (``ADAPT_CTRL.LEVEL_FREEZE``)
   * - ``defect_i``
     - in
     - ``defect_state_t``
     - ``freeze`` freezes the level adaptation
   * - ``reinit_i``
     - in
     - ``adapt_reinit_t``
     - re-init request, ``valid``, ``levels`` and ``index`` are used
   * - ``eq_word_i``
     - in
     - ``bit_word_t``
     - equalized word from the adaptive equalizer
   * - ``detect_o``
     - out
     - ``detect_word_t``
     - decided bits with the index, defect flags (as ``erase``) and tag of their word
   * - ``margin_o``
     - out
     - ``vit_margin_t``
     - amplitude margin, one value per input word
   * - ``error_o``
     - out
     - ``detector_error_t``
     - branch error of each decided word, for the lock-quality check
   * - ``levels_o``
     - out
     - 10 x ``VIT_LEVEL_W``
     - the level table in use, branch k in element k, for ``VIT_LEVELk``

``VIT_LEVEL_W`` is 10, the sample width, and ``VIT_MARGIN_W`` is 12.

Trellis and branches
--------------------

Bits are numbered by their channel-bit index n, as on the threshold detector page. The
equalized sample z[n] is the sample in lane i of the equalized word with index I, where
n = I + i. The equalizer's cursor is five bits back, so with the bit polarity
s[n] = 2 b[n] - 1 (bit 1 is a positive sample) it shapes the samples to::

    PR(a,b,a):    z[n] = a s[n-6] + b s[n-5] + a s[n-4]
    PR(a,b,b,a):  z[n] = a s[n-7] + b s[n-6] + b s[n-5] + a s[n-4]

So z[n] is the sample of bit n - 5 (the sample taken at or just before that bit), and bit
n - 4 is the newest bit it depends on. The trellis step that appends bit n compares
z[n + 4] with the level of the branch (b[n-3], b[n-2], b[n-1], b[n]). For PR(a,b,a) the
oldest of the four bits has no effect.

A state is the last three bits. Runs of one are never decided, so the states are the six
three-bit patterns without ``010`` and ``101``, and the branches are the ten four-bit
patterns without them. The table gives the branch numbers (the index k of ``VIT_LEVELk``)
and the levels that every mode load writes. A pattern is written oldest bit first.

.. list-table::
   :header-rows: 1

   * - Branch
     - Pattern
     - From state
     - To state
     - PR(a,b,b,a) level
     - PR(a,b,a) level
   * - 0
     - 0000
     - S0 (000)
     - S0 (000)
     - -2a - 2b
     - -2a - b
   * - 1
     - 0001
     - S0 (000)
     - S1 (001)
     - -2b
     - -b
   * - 2
     - 0011
     - S1 (001)
     - S2 (011)
     - 0
     - b
   * - 3
     - 0111
     - S2 (011)
     - S3 (111)
     - 2b
     - 2a + b
   * - 4
     - 1111
     - S3 (111)
     - S3 (111)
     - 2a + 2b
     - 2a + b
   * - 5
     - 1110
     - S3 (111)
     - S4 (110)
     - 2b
     - b
   * - 6
     - 1100
     - S4 (110)
     - S5 (100)
     - 0
     - -b
   * - 7
     - 1000
     - S5 (100)
     - S0 (000)
     - -2b
     - -2a - b
   * - 8
     - 1001
     - S5 (100)
     - S1 (001)
     - 2a - 2b
     - -b
   * - 9
     - 0110
     - S2 (011)
     - S4 (110)
     - -2a + 2b
     - b

Here a and b are ``LEVEL_A`` and ``LEVEL_B`` of the loaded entry (unsigned), and each
initial level is clamped to the level range -512 to 511. With the archive settings a = 100
and b = 200, for example, the PR(a,b,a) table reads -400, -200, 200, 400, 400, 200, -200,
-400, -200, 200.

Branch metric
-------------

For every step and every branch the unit forms::

    e  = x - L                       (11-bit, x the step's sample, L the branch's level)
    m  = min(|e|, 511)               (9-bit)
    BM = (m * m) >> 6                (12-bit, 0 to 4080)

The largest single-step metric is ``BM_MAX`` = 4080. The step that appends bit n uses
x = z[n + 4]. The metrics of a word are formed in the clock in which it arrives, from the
level table of that clock, which holds every update and load of earlier clocks. The one
exception is the word in which a frame-boundary switch takes effect: its lanes from the
switch lane on use the initial levels of the pending entry (see `Mode loads and
switches`_).

Four steps per word
-------------------

The equalized word with index I appends bits I - 4 to I - 1, the bits of the word before
it. Its lanes 0 to 3 are the samples of its four steps, in order.

A four-step path from state i = (b[I-3], b[I-2], b[I-1]) to state
j = (b[I+1], b[I+2], b[I+3]) is fixed by i, j and the free bit c = b[I]. Writing
i = (p, q, r) and j = (u, v, w), its four branches are pqrc, qrcu, rcuv and cuvw. Its
metric is the sum of its four branch metrics, at most ``4 BM_MAX`` = 16320 (14 bits). The
number of four-step paths between each pair is the fourth power of the single-step
transition matrix:

.. list-table::
   :header-rows: 1

   * - From \\ to
     - S0
     - S1
     - S2
     - S3
     - S4
     - S5
   * - S0
     - 1
     - 1
     - 1
     - 2
     - 2
     - 1
   * - S1
     - 1
     - 1
     - 0
     - 1
     - 1
     - 1
   * - S2
     - 2
     - 2
     - 1
     - 1
     - 1
     - 1
   * - S3
     - 2
     - 2
     - 1
     - 1
     - 1
     - 1
   * - S4
     - 1
     - 1
     - 1
     - 1
     - 1
     - 0
   * - S5
     - 1
     - 1
     - 1
     - 2
     - 2
     - 1

The 34 non-zero pairs are the merged branches. Eight of them hold two parallel paths,
which differ only in b[I]. We resolve them before the add-compare-select: the merged
metric is the smaller sum, a tie takes b[I] = 0, and the gap between the two sums is kept
for the margin. A pair with one path has that path's b[I] and no gap.

Add, compare and select
-----------------------

Each state keeps a path metric P. For every state j the candidates are P[i] + BM4(i, j)
over its merged predecessors i (five or six of them, taken in state order). Candidate u
beats candidate v when u < v, and on a tie the candidate from the lower state wins. The
winner becomes the new P[j], and the runner-up (the candidate beaten by the winner alone)
is kept for the margin. This is the only loop that closes in one clock.

Path metrics are stored modulo 2^17, and every comparison is made by subtraction: u beats
v when ``(u - v) mod 2^17``, read as a 17-bit signed number, is negative. This gives the
same result as exact arithmetic as long as no two compared values are 2^16 or more apart,
and the bound below guarantees that with room to spare. After a reset every path metric
is zero.

Spread bound
~~~~~~~~~~~~

Let P_t be the exact metrics after single step t and m_t their minimum. Each state has a
predecessor, and the single-step transition matrix first has every entry positive at the
fifth power, so every state j can be reached from every state in exactly five steps. Two
facts follow for any t at least 5 steps after the reset:

- P_t[j] <= m_{t-5} + 5 BM_MAX, taking the path from the best state at t - 5;
- P_t[j] >= m_{t-5}, because metrics never decrease along a path.

So the spread max P_t - min P_t is at most ``5 BM_MAX`` = 20400, and before step 5 it is
at most t BM_MAX. The merged ACS computes exactly P_t at word boundaries, because the
minimum over merged branches equals four single-step minimum operations. A candidate
P[i] + BM4(i, j) lies between m_{t-5} and m_{t-5} + 9 BM_MAX, so two candidates for one
state are at most ``9 BM_MAX`` = 36720 apart, and the best-state search compares metrics
at most 20400 apart. The smallest width W with 36720 < 2^(W-1) is 17, which is the metric
width. Note that the argument needs paths of exactly five steps. Paths of exactly three or
four steps do not join every pair of states (the table above has zeros), so a bound of
3 BM_MAX or 4 BM_MAX would be wrong.

The proof needs a form of the bound that holds from one word to the next. S0 and S1 have
the same single-step predecessors (S0 and S5), and so do S3 and S4 (S2 and S3), so their
metrics never differ by more than ``BM_MAX``. With that, one merged step keeps the spread
within 5 BM_MAX: every state has the best state among its merged predecessors, except S2
(which lacks S1) and S5 (which lacks S4), and those two have S0 and S3, each within
``BM_MAX`` of the missing one.

Survivor memory and decisions
-----------------------------

Each state holds a survivor of 48 bits (12 words) by register exchange. When state j takes
its winner from state i, its new survivor is the survivor of i with its oldest word
dropped and the word (b[I], j's three bits) appended, lane 0 being b[I]. After a reset
the survivors hold the pattern that ends in the state's own bits and is free of runs of
one:

.. list-table::
   :header-rows: 1

   * - State
     - S0
     - S1
     - S2
     - S3
     - S4
     - S5
   * - Reset survivor, newest bit last
     - 0...0000
     - 0...0001
     - 0...0011
     - 1...1111
     - 1...1110
     - 1...1100

So every survivor is always a legal d = 1 sequence that ends in its state's bits.

The best state is the state with the smallest path metric, compared by subtraction as
above, with a tie going to the lower state. The decided word with index I is the oldest
word of the best state's survivor after the ACS of the equalized word with index I + 48,
twelve words later.

Level adaptation
----------------

The adaptation uses the decided bits. The sample x = z[n + 4] of the step that appends
bit n is paired with the decided branch (b[n-3], b[n-2], b[n-1], b[n]) and its branch
number. The samples of the equalized word with index I thus need the decided words with
indices I - 8 and I - 4. A decided pattern that holds ``010`` or ``101`` has no branch,
and its sample is skipped. A word's samples are skipped as well when either of the two
decided words belongs to a word that arrived before the last reset.

For every branch k the errors of the word's matching samples are summed with the level
table in use, and the sum is added to the branch's accumulator A[k]::

    E[k]  = sum over the word's samples on branch k of (x - L[k])   (13-bit)
    S     = A[k] + E[k]
    T     = 16 * THRESHOLD
    if S >= T:   L[k] = min(L[k] + 1, 511), A[k] = 0
    elif S <= -T: L[k] = max(L[k] - 1, -512), A[k] = 0
    else:        A[k] = S

A branch with no sample in the word is left alone. ``THRESHOLD`` of 0 turns the
adaptation off, and the levels keep their initial values. The accumulators are 13-bit
signed and always stay strictly between -T and T, so the levels move by at most one LSB
per word. While ``adapt_ctrl_i.levels`` or ``defect_i.freeze`` is high in the clock of an
update, the update is skipped (no accumulation and no move), and the levels and
accumulators hold.

A sample is used only when it arrived after the last load of the level table (see
below), so a reload always starts from the programmed values.

Timing of the adaptation
~~~~~~~~~~~~~~~~~~~~~~~~

Let equalized word k arrive in clock A_k. Its decided word (the bits of its own index) is
taken from the survivor memory in clock A_{k+15}. The error sums of word k's samples are
formed in clock A_{k+15} from the level table as it is in that clock, and the
accumulators and levels are updated at the end of clock A_{k+16}, with the freeze inputs
and ``THRESHOLD`` of that clock. A level moved by word k is first used in the branch
metrics of word k + 17 and in the error sums of word k + 2. The sums of word k + 1 are
therefore formed before the update of word k and may be added to an accumulator that this
update cleared.

Branch error
~~~~~~~~~~~~

The unit exports the errors that the adaptation forms, so that the lock-quality check
can judge the detector against its adapted levels (:doc:`lqc`). In clock A_{k+15}, when
the sums of word k are formed, ``error_o`` is loaded with one word that is valid from the
next clock for one clock:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``index``
     - the index of decided word k - 1, I(k) - 4
   * - ``error[i]``
     - x - L[b] of step i of word k, the sample z[I(k) + i] against the level in use of its
       decided branch b, as an 11-bit signed value
   * - ``used[i]``
     - 1 when step i has a branch and its sample is usable for the adaptation

Step i of word k appends bit I(k) + i - 4, so lane i of the error word belongs to bit
``index`` + i, exactly as the lanes of a decided word. A lane without a branch (pattern
``010`` or ``101``), an unusable sample and every lane in the clock of a re-init word have
``used`` clear and ``error`` 0. A word is loaded in every clock A_m once a decided word
has been taken, so the first one after a reset carries the index of decided word 0 with
no used lane. A load does not clear the word of its own clock, because the load makes
unusable only the samples of later clocks. The freeze inputs and a ``THRESHOLD`` of 0 do
not affect the export.

The error of decided word j is therefore valid 1 clock after the Viterbi input word
j + 16, 2 words after its decided word left ``detect_o``.

Mode loads and switches
-----------------------

The unit holds a working copy of ``THRESHOLD``. The level table is loaded with the
initial levels of an entry on these events, which also clear every accumulator:

.. list-table::
   :header-rows: 1

   * - Event
     - Entry
     - Samples that use the new table
   * - ``load_active``
     - active
     - words arriving in later clocks
   * - ``switch_now``
     - pending
     - words arriving in later clocks
   * - frame-boundary switch
     - pending
     - the sample of bit B, z[B + 5], and every later sample

A switch is exact at bit B: the sample of bit B and every later sample meet the new
levels, and the samples before it meet the old ones. Note that the step that appends bit
B still uses the sample of bit B - 1 with the old table. The sample of bit B arrives after
the tagged word, because of the equalizer's five-bit cursor. When the tag arrives in
lane t of the word with index I (so B = I + t), the unit remembers the switch, and the
load happens in the next valid word at lane t + 1 when t is at most 2, or in the valid
word after that at lane 0 when t is 3. We call that word the switch word and that lane the
switch lane. The working copy of ``THRESHOLD`` is loaded with the table.

If several loads meet in one clock, ``load_active`` wins over ``switch_now``, which wins
over a frame-boundary switch. A command load cancels a frame-boundary switch that is
still waiting for its switch word. The path metrics and survivors carry on across every
load, because the trellis is the same for both targets.

A load makes every sample that arrived before it unusable for the adaptation, so updates
already on their way are dropped. A word that arrives in the clock of a command load is
unusable as a whole. In the switch word the lanes before the switch lane are unusable and
the lanes from it on are used.

Level re-init
-------------

A re-init request (``reinit_i.valid`` with ``levels`` set) returns the level table to the
initial levels of the last load, exactly as that load wrote them, and clears every
accumulator. ``THRESHOLD`` keeps its working copy, and the path metrics and survivors carry
on. The request carries a bit index, and the unit applies it to the first word it accepts
whose lane-0 index i satisfies sd(i, index) >= 0, where sd is the 16-bit modulo difference
read as a signed number. We call that word the re-init word. For example, a request with
index 0x1040 that arrives while words 0x1000 and on are flowing is applied to word 0x1040,
and one with index 0x0FF0 to the next word that arrives.

These rules make the request exact:

- A request is taken at the end of the clock in which it arrives, so it can apply to a word
  of a later clock only.
- It stays pending until it is applied. A new request replaces a pending one: the pending
  ``levels`` flag is ORed with the new one, and the index becomes the new index. A request
  with ``levels`` clear therefore moves the index of a pending one without adding its own.
  A request that arrives in the clock of the re-init word of the pending one is pending on
  its own afterwards.
- ``rst_ni``, a soft reset and ``switch_now`` clear a pending request, including one that
  arrives in that clock. ``load_active`` and a frame-boundary switch do not.
- The unit decides one clock ahead whether the next word is the re-init word, from the index
  of the word before it plus 4, so that the level choice on the branch-metric path reads
  only registers. Consecutive words always differ by 4, and an assertion checks it. The
  first word after ``rst_ni`` or a soft reset has no word before it and never applies a
  request. A request due on it is applied to the word after it.

In the re-init word all four steps form their branch metrics with the initial levels of the
last load, and at the end of that clock the table is written with them. The word's own
samples are used for the adaptation and every earlier sample is dropped, as for the lanes
after the switch lane of a switch word. The freeze inputs do not hold the table back.

When the re-init word is also a switch word, its lanes before the switch lane use the
initial levels of the last load and the lanes from the switch lane on use the pending
entry's, the switch load writes the table, and the request is used up. When a command
load falls in the clock of the re-init word, the word's metrics still use the initial
levels of the last load, the command load writes the table and the word's samples are
dropped as usual. A ``load_active`` uses the request up, and a ``switch_now`` clears it.

Amplitude margin
----------------

For state j the competitor is the best path into j other than the survivor. Its distance
to the survivor is the smaller of two values: the runner-up candidate minus the winner,
and the parallel-path gap of the winning merged branch (when it has two paths). The margin
of equalized word k is this distance at the best state after the ACS of word k, saturated
at 4095.
It is in branch-metric units, so one LSB is 64 squared sample LSBs.

Outputs and latency
-------------------

A latency of n words plus c clocks means that the output for input word k is valid c
clocks after the clock in which input word k + n arrived.

.. list-table::
   :header-rows: 1

   * - Path
     - Words
     - Clocks
   * - ``eq_word_i`` to ``detect_o`` (``VIT_LAT_WORDS``, ``VIT_LAT_CLOCKS``)
     - 14
     - 2
   * - ``eq_word_i`` to ``margin_o``
     - 2
     - 3
   * - ``eq_word_i`` of word k to ``error_o`` of decided word k
     - 16
     - 1
   * - level update loop, word k's samples to the branch metrics of word k + 17
     - 17
     - 0

``detect_o`` carries for word k its ``index``, its ``tag``, its ``defect`` flags in
``erase`` and the decided bits in ``bits``, lane i being bit I + i. A word on
``eq_word_i`` is accepted in every clock in which ``valid`` is high and ``soft_rst_i`` is
low, and bubbles advance nothing. After a reset nothing appears on ``detect_o`` until the
fifteenth word has arrived, and nothing on ``margin_o`` until the third.

The stages are word-gated. Word k has its branch metrics registered in clock A_k, its
merged metrics in A_{k+1} and its ACS in A_{k+2}. The read-out takes the oldest survivor
word of the best state in the clock after the ACS of word k + 12 (clock A_{k+14}), and
the margin takes two clocks after the ACS of word k.

Reset
-----

``rst_ni`` and ``soft_rst_i`` return every register to its reset value: path metrics 0,
survivors as in the table above, levels and accumulators 0, ``THRESHOLD`` 0, no switch
waiting, no re-init request pending, every pipeline stage and the decided bits empty.
Words presented while
``soft_rst_i`` is high are ignored, and words in flight never appear at an output. Note
that the outputs are registers, so a word already on ``detect_o`` or ``margin_o`` in the
clock in which ``soft_rst_i`` is high is still presented in that clock. ``rst_ni`` clears
the outputs at once. The levels read 0 until the ``load_active`` that follows every reset
loads them.

Implementation
--------------

Every stage before the read-out is word-gated. ``sw_vit_branch`` forms the 40 errors and
squares them in the clock in which the word arrives. The square is taken of the 10-bit
error directly, and a separate range check substitutes ``BM_MAX`` when |e| passes 511,
so no absolute value sits in front of the multiplier. The lane choice of a switch word
reads only registers (the waiting switch and a registered copy of the pending entry's
initial levels, which cannot change while a switch is armed), so neither the input valid
nor the soft reset reaches the metric path. ``sw_vit_merge`` adds the four metrics of each
of the 42 four-step paths and resolves the eight parallel pairs. ``sw_vit_acs`` adds the
path metrics, compares every pair of candidates of a state by subtraction in parallel
(15 subtractors per state) and selects the winner and the runner-up with and-or
multiplexers. ``sw_vit_readout`` finds the best state with another 15 comparisons and
takes its oldest survivor word, for the output in every clock and for the adaptation at
the next word. ``sw_vit_levels`` holds the sample line (15 words), the decided words, the
error sums, the table and the copy of the last loaded table that a re-init restores.
``sw_vit_reinit`` keeps the request and
registers the re-init decision for the next word.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Register
     - Field
     - Meaning
   * - ``VIT_CTRL`` (mode word 46)
     - ``THRESHOLD`` [7:0]
     - accumulator threshold in units of 16 sample LSBs, 0 turns the adaptation off
   * - ``PR_LEVELS`` (mode word 19)
     - ``LEVEL_A``, ``LEVEL_B``
     - a and b of the initial levels, in sample LSBs
   * - ``DETECT_CTRL`` (mode word 18)
     - ``TARGET``, ``DETECTOR``
     - the target of the initial levels, and the detector the select takes
   * - ``VIT_LEVELk`` (0x0D0 + 4k)
     - [9:0], sign-extended
     - level of branch k in use (``levels_o``)
   * - ``ADAPT_CTRL`` (0x028)
     - ``LEVEL_FREEZE`` [1]
     - freezes the adaptation

Detector select
---------------

``sw_detect_select`` picks, lane by lane, the decided bits of the Viterbi detector or of
the threshold detector, as ``DETECTOR`` of the working copy says, and passes the index,
erasure flags and tag of the threshold copy. It is combinational from its inputs to
``detect_o``, and only its working copy of ``DETECTOR`` is a register.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``clk_i``, ``rst_ni``, ``soft_rst_i``
     - in
     - 1 each
     - clock and resets as above
   * - ``mode_ctrl_i``
     - in
     - ``mode_ctrl_t``
     - ``load_active`` and ``switch_now``
   * - ``cfg_active_i``, ``cfg_pending_i``
     - in
     - ``mode_cfg_t``
     - field ``detect.detector``
   * - ``threshold_i``
     - in
     - ``detect_word_t``
     - delayed threshold copy from ``sw_detect``
   * - ``viterbi_i``
     - in
     - ``detect_word_t``
     - decided word from ``sw_viterbi``, in the same clock as the threshold copy
   * - ``detect_o``
     - out
     - ``detect_word_t``
     - selected word towards the erasure marking
   * - ``disagree_o``
     - out
     - ``lane_mask_t``
     - lanes whose two decisions differ, zero when ``threshold_i.valid`` is low

The working copy loads like the other units: from the active entry on ``load_active``,
from the pending entry on ``switch_now`` and when a valid word with ``tag.active`` passes,
with the same priority. In the tagged word the lanes from ``tag.lane`` on take the pending
entry's detector and the lanes before it the old one. Resets return the copy to
``DET_THRESHOLD``. The two input words must be in step, and an assertion checks that
their valids and indices agree.

Verification
------------

Three proofs run under ``make formal``, and the RTL carries the same properties as
concurrent assertions, so every unit test checks them too.

.. list-table::
   :header-rows: 1

   * - Proof
     - Depth
     - Property
   * - ``vit_acs``
     - unbounded, induction of depth 1, with 2-bit single-step metrics (``BM_MAX`` 3,
       6-bit path metrics, two survivor words)
     - ``sw_vit_merge`` and ``sw_vit_acs`` with an update in every clock (a clock without
       one changes nothing): every pair of path metrics, read as a signed modulo
       difference, is within 5 BM_MAX, S0 and S1 (and S3 and S4) are within ``BM_MAX``,
       every survivor is free of runs of one and ends in its state's bits, and every
       merged metric is at most 4 BM_MAX, with the merged branches from one state into
       S0 and S1 (and into S3 and S4) within ``BM_MAX`` of each other
   * - ``vit_levels``
     - unbounded, induction of depth 3, full size
     - ``sw_vit_levels`` with free inputs: each accumulator stays strictly between -T and
       T (and at 0 while T is 0), a level moves by at most one LSB per clock without a
       load or re-init and never wraps, a frozen or idle clock moves no level, the table
       that a re-init restores is the last loaded one, and after a load or a re-init
       every level equals its loaded value and every accumulator is 0
   * - ``vit_reinit``
     - unbounded, induction of depth 4, full size
     - ``sw_vit_reinit`` with free requests, clears, resets and words whose indices step
       by 4: the pending flag and index follow the rules above, a request is never applied
       to a word before its index, it is applied to the first accepted word at or past its
       index (except the first word after a reset), nothing is applied without a pending
       request, and a request is applied at most once

The assertions in the RTL add the rest: one winner and one runner-up per state at every
update, one best state, branch metrics at most ``BM_MAX``, the runner-up never below the
winner, consecutive word indices 4 apart, and at the detector
select that both input words are in step.

``error_o`` has no unit test of its own. The lock-quality check asserts that every branch
error word meets the framer-input word of the same index, and the top-level tests compare
every output beat, whose erasures depend on the branch error, with the model.

The unit tests are file driven. ``dv/units/viterbi/gen_vectors.py`` expands a case from
``dv/tests/cases/viterbi`` into one stimulus line and one expected line per clock. The
generator runs its own reference of this page, with exact integer path metrics and an
assertion on the spread bound, and replays every line through the bit-true model
(``dv/model/sw_model/viterbi.py``), stopping when the two disagree. The project model does
not yet take re-init requests, so the generator skips the replay of a case that sends them
and prints that it did. The testbench drives ``sw_viterbi`` and ``sw_detect_select``
together, the threshold copy arriving in the clock of each decided word with a few bits
flipped, and compares every output in every clock (data fields only while ``valid`` is
high, levels always).

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``viterbi_clean_abba``, ``viterbi_clean_aba``
     - noise-free streams (d = 2 and d = 1), fixed levels and then adapting
   * - ``viterbi_noisy_abba``, ``viterbi_noisy_aba``
     - Gaussian noise, asymmetry and levels programmed away from the channel, with
       bubbles
   * - ``viterbi_limits``
     - initial levels clamped at both ends, then driven to 511 and -512 by an
       overdriven channel
   * - ``viterbi_freeze``
     - ``ADAPT_CTRL.LEVEL_FREEZE`` and the defect freeze under traffic
   * - ``viterbi_reset``
     - soft reset and ``rst_ni`` in mid-stream, a word right after each, then a command
       switch
   * - ``viterbi_full_scale``
     - samples pinned at +511 and -512 for hundreds of words inside a noisy stream
   * - ``viterbi_switch``
     - frame-boundary switches between the targets with the tag in every lane, two
       switches four words apart, and a command switch, with the detector select changing at bit B
   * - ``viterbi_bubbles``
     - noisy PR(a,b,a) with asymmetry and 30 % bubbles
   * - ``viterbi_long``
     - both targets, adaptation, freezes, switches, soft reset and ``rst_ni`` in one
       stream, the test of the mutant rows
   * - ``viterbi_reinit``
     - re-init requests against adapted levels: replaced, already passed, in the clock of
       a soft reset, due inside a switch word, cleared by ``switch_now``, pending across
       ``rst_ni`` and sent before the first word after it, and random requests (some in
       the clock of the word they apply to) under freezes

Results
~~~~~~~

Every test above passes with ``+verilator+seed+1`` and the vectors of ``--seed 1``, and
the three proofs pass. In ``viterbi_reinit``
132 requests are sent and 77 applied. The six mutant rows drawn for ``rtl/viterbi`` are
killed by ``viterbi_long``. Of them, the two in ``sw_vit_levels`` (rows 49 and 50) were run
again with ``dv/mutants/run.sh 49 50`` after the re-init was added, and the four in
``sw_vit_readout`` and ``sw_vit_acs`` cover no changed line.

The figures below were measured before the level re-init was added. On the current RTL
``make synth-units`` gives 154,334 cells and -51.905 ns after the floorplan repair, again
on the unbuffered word enable (1,960 loads), and the repair-only steps below were not
taken again. The addition sits beside the adaptation (a copy of the table and the
request register), and
the level choice of the branch metrics still reads only registers.

``syn/synth.sh sw_viterbi rtl/viterbi/sw_viterbi.f build/syn/sw_viterbi`` gives 143,086
cells, about half of them ABC buffers, and reports a slack of -47.8 ns at the slow
corner, so the script fails. Every failing path runs through one of the unbuffered
word-enable nets (the input valid with the soft reset, and the ACS update), which drive
several hundred flip-flops each before placement. To judge the logic we removed the ABC
buffers and ran OpenROAD's ``repair_design`` on the netlist without placement (wire-load
estimate), which leaves 72,418 cells. The register-to-register slacks are then:

.. list-table::
   :header-rows: 1

   * - Paths into
     - Slow-corner setup slack
   * - ``sw_vit_acs`` path metrics from themselves (the one-clock loop)
     - +2.71 ns
   * - ``sw_vit_branch`` metrics (error, square, range check)
     - +1.74 ns
   * - ``sw_vit_merge`` sums and gaps
     - +4.14 ns
   * - ``sw_vit_levels`` error sums and table
     - +3.24 ns
   * - ``sw_vit_readout`` best state, output and margin
     - +5.17 ns

The enable nets still show up to -2.8 ns after that repair, because it left nets of 531
and 299 loads unbuffered. They are buffered by the flow's own repair after placement,
which was not run for this unit.
