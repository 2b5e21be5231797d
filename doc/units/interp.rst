Interpolator and NCO
====================

The interpolator turns the sample stream from the front end into samples at bit
instants. Its NCO is a time accumulator. It holds t, the time of the next bit instant in
input samples, measured from sample 0 of the current sample word, and adds the gap to the
following instant once per bit. The gap is the bit period T, except at a frame-boundary
switch. Every instant below 4 belongs to the current word, its integer part picks the
four samples around it and its fraction is the interpolation phase mu. Four parabolic
Farrow lanes compute the samples, and a compactor packs the 0 to 4 results of each word
into dense four-wide bit words.

The unit is ``sw_interp`` in ``rtl/interp`` with the file list ``rtl/interp/sw_interp.f``.
Its submodules are ``sw_interp_period`` (one period pipeline), ``sw_interp_nco`` (kick,
operands and accumulator), ``sw_interp_farrow`` (one lane of interpolation) and
``sw_interp_compactor``.

Ports
-----

=================  ===  =================  ====================================================
Port               Dir  Type               Meaning
=================  ===  =================  ====================================================
``clk_i``          in   1                  80 MHz clock
``rst_ni``         in   1                  asynchronous reset, active low
``soft_rst_i``     in   1                  datapath soft reset, synchronous, level
``mode_ctrl_i``    in   ``mode_ctrl_t``    ``load_active`` and ``switch_now`` are used
``cfg_active_i``   in   ``mode_cfg_t``     active entry, fields ``nco.period`` and
                                           ``detect.target``
``cfg_pending_i``  in   ``mode_cfg_t``     pending entry, same fields
``sample_i``       in   ``sample_word_t``  samples at the decimated rate, lane 0 oldest
``nco_ctrl_i``     in   ``nco_ctrl_t``     relative frequency and phase kick from the timing
                                           loop
``switch_req_i``   in   ``switch_req_t``   frame-boundary switch, bit B and mode, held until
                                           acknowledged
``switch_ack_o``   out  1                  pulse, the request has been taken
``fe_switch_o``    out  1                  pulse, the front end loads gain, offset and FIR from
                                           the pending entry
``bit_word_o``     out  ``bit_word_t``     dense word of four samples at bit instants
``nco_index_o``    out  16                 index of the bit at the next instant t
``period_o``       out  24                 period T of the pipeline in use
``clamp_o``        out  1                  pulse, a word was stepped with a clamped period
=================  ===  =================  ====================================================

All outputs come from registers. ``bit_word_o.defect`` is always zero. The parameter
``FE_LEAD_BITS`` (default 32) sets the lead of ``fe_switch_o``.

Number formats
--------------

Times and periods are in input samples at the decimated rate. All of them share one
fraction of 19 bits, so the LSB is 2^-19 sample. A format i.f has i integer and f
fraction bits.

============================  =========================  ==============================  =========================
Quantity                      Format                     Range                           Resolution
============================  =========================  ==============================  =========================
T_nom, mode field ``PERIOD``  unsigned, 5.19 bits        0 to 32 - 2^-19                 1.8e-6 of T at T = 1.067
T, period in use              as T_nom                   ``NCO_PERIOD_MIN`` to ``_MAX``  as T_nom
freq, from the timing loop    signed 21 bits, 2^-24      -1/16 to 1/16                   6e-8
t, time of the next instant   signed 6.19 bits (25)      -3 to 28                        2^-19 sample
mu, interpolation phase       unsigned 10 bits, 2^-10    0 to 1023                       1/1024 sample
kick from the timing loop     signed 22 bits, 2^-24 bit  -1/8 to 1/8 bit                 6e-8 bit
S, kick awaiting a word       signed 3.19 bits (22)      -4 to 4 - 2^-19                 2^-19 sample
============================  =========================  ==============================  =========================

The clamp limits are ``NCO_PERIOD_MIN`` = 532273 (1.01523 samples per bit, the smallest
value at or above 1/0.985) and ``NCO_PERIOD_MAX`` = 8388608 (16 samples per bit). The
minimum gap between two bit instants is ``NCO_GAP_MIN`` = 262144 (1/2 sample), and the
history limit of t is ``NCO_TIME_MIN`` = -3 samples. All four are named in ``sw_pkg``.

Period pipeline
---------------

The unit has two identical period pipelines, 0 and 1. The role bit R names the one in
use, which works from the working copy of T_nom. The other one copies the pending
entry's ``nco.period`` in every clock, so the new period is ready when bit B comes. At a
frame-boundary switch R flips and no pipeline has to refill.

The timing loop's integrator counts positive when the bits should come faster, so it
shortens the period. With f = -freq x 2^-24 every pipeline forms T = T_nom x (1 + f) as::

    F(c+1)   = nco_ctrl_i.freq           if freq_valid in clock c, else F(c)
    P(c+1)   = N(c) * F(c)                                  (24 x 21 bits, signed)
    Nd(c+1)  = N(c)
    raw      = Nd(c) - (P(c) >>> 24)                         (floor of the product)
    T(c+1)   = clamp(raw, NCO_PERIOD_MIN, NCO_PERIOD_MAX), clamped(c+1) = raw outside
    H(c+1)   = T(c) >> 1                                    (half period, floor)
    M(c+1)   = T(c), 2 T(c), 3 T(c), 4 T(c) and clamped(c)   (multiples register)

Here N is the nominal register of the pipeline. F is shared by both pipelines, so f
carries over a switch unchanged. A ``freq_valid`` in clock c reaches the multiples
register in clock c+4, and the first sample word stepped with it is the one presented in
clock c+5 (see Operands).

``period_o`` in clock c is T(c) of pipeline R.

Kick
----

The kick moves the next bit instant. The timing loop's kick is in bits and positive
when the instants should come earlier, so it is turned into samples with the period in
use and subtracted::

    Q(c+1)  = kick_valid(c) ? kick(c) * T_R(c) : 0             (22 x 24 bits, signed)
    S(c+1)  = sat22((word(c) ? 0 : S(c)) - (Q(c) >>> 24))
    D(c+1)  = max(S(c+1), L(c))

where ``word(c)`` means a valid sample word in clock c, sat22 saturates to -4 and
4 - 2^-19, and L is the limit of a negative kick::

    G(c) = min(T_R(c), 4)                                     no switch armed
    G(c) = min(T_R(c) - (T_R(c) >> 1), T_X(c), 4)             switch armed

    L(c) = NCO_GAP_MIN - G(c)

T_R and T_X are the periods of the pipeline in use and of the other one, read from their
multiples registers (the T field of M). ``switch_now`` and the resets clear Q, S and D
at the end of their clock. A word in clock c applies D(c) to the time it leaves for the
next word, and the kick leaves S at the same time. The part of a negative kick beyond L
is dropped.

D never moves the next instant closer than ``NCO_GAP_MIN`` to the instant before it,
because the gap behind the next instant is T, or at a switch one of T_R, T_X and the
switch gap T_R + Delta (never below the upper half of T_R), and after a word that took
no instant the previous one lay before sample 0. The limits ``NCO_GAP_MIN - min(T, 4)``
and ``NCO_GAP_MIN - min(T - (T >> 1), 4)`` are formed in the period pipelines next to
the multiples, so only one compare is left in the kick path. A kick in
clock c is applied by the first word presented in clock c+2 or later, and it first moves
an instant of the word after that.

Accumulator
-----------

For a valid word in clock c with time t, the candidates are::

    c_0 = t
    c_j = t + O_j        (j = 1 to 4)

where O_j is the sum of the gaps from instant 0 to instant j, held in the operand
register (below). The number of instants in the word is::

    k = number of j in 0..3 with c_j < 4          (0 to 4)

Lane j carries instant j of the word for j < k. Because every gap is at least
``NCO_GAP_MIN``, the candidates rise with j, and at most four instants are taken. The
accumulator then advances::

    t'    = c_k - 4 + D(c)           (c_0 - 4 + D(c) when k = 0)
    t(c+1) = max(t', NCO_TIME_MIN)
    index(c+1) = index(c) + k

A candidate c_4 below 4 is a fifth instant. It is not taken in this word but carried
into the next one as a negative t. Bubbles leave t and the index unchanged.

For an instant at time c_j, with ``n = floor(c_j)`` (-3 to 3) and the fraction
``c_j - n``, the lane uses::

    mu = floor((c_j - n) * 1024)                   (bits 18 to 9 of the fraction)

The bits below mu are dropped. The clamp of t at ``NCO_TIME_MIN`` keeps every instant
within the samples that the lanes reach. It acts only when negative kicks pile up at the
top rate or right after a switch whose gap is short, and it then moves the next instant
later.

Operands
--------

The operand register holds O_1 to O_4 of the word to come and a clamp flag. In every
clock it loads the set that belongs to the next word, from the multiples registers of
that clock. With the old period T_a (pipeline R) and the new period T_n (the other
pipeline), the sets are:

====================  ========================================================  ========================================
Set                   O_j                                                       Used when
====================  ========================================================  ========================================
plain R               j T_a                                                     no switch near
plain X               j T_n                                                     the word after the one that formed bit B
mixed m (m = 1 to 4)  j T_a for j < m, m T_a + Delta + (j - m) T_n for j >= m   a switch is armed and bit B is candidate
                                                                                m
====================  ========================================================  ========================================

The switch term is::

    Delta = (phi_new ? H_n : 0) - (phi_old ? H_a : 0)

with phi = 1 (half a bit) for PR(a,b,a), whose samples sit at cell centres, and phi = 0
for PR(a,b,b,a), whose samples sit at cell edges. phi_old comes from the working target
and phi_new from the pending entry's target. The gap from bit B-1 to bit B is then
T_a + Delta, which is T_old x (1 - phi_old) + T_new x phi_new with the halves rounded
down, and every later gap is T_n. The clamp flag of a plain set is that of its
pipeline, and a mixed set carries the OR of both.

The set is chosen by the distance m = B - index, in 16-bit modulo arithmetic, of bit B
from the next instant. After a word that took k instants, the next set is:

- mixed (m - k) when a switch is armed and 1 <= m - k <= 4,
- plain X when a switch is armed and m - k <= 0, which completes the switch (below),
- plain R otherwise, with R after the word.

In clocks without a word, k is taken as 0. A ``load_active`` or ``switch_now`` in the
clock selects plain R.

Frame-boundary switch
---------------------

A request is taken in a clock where ``switch_req_i.valid`` is high, no switch is armed,
``switch_ack_o`` is low and neither a reset, ``load_active`` nor ``switch_now`` is
active. ``switch_ack_o`` pulses in the next clock and the switch is armed with B and the
mode. B must be ahead of ``nco_index_o`` by more than ``FE_LEAD_BITS`` when the request
is taken, which the framer's lead of ``SWITCH_LEAD_BITS`` guarantees. The framer holds
the request until it sees the acknowledge.

The word that forms bit B (the first with an armed switch and k >= m) completes the
switch at the end of its clock: R flips, the working target loads from the pending
entry, the switch is disarmed, and the following words run on T_n. Bit B is tagged in
the lane that takes it. If B is taken in the same word (m < k), that is lane m. If B was
candidate k, it is carried and becomes lane 0 of the next word that takes an instant.

For example, a CD 2x to DVD 1x switch at D = 8 (T from 4.63 to 1.53, both PR(a,b,a))
gives a gap from B-1 to B of 4.63 / 2 + 1.53 / 2 = 3.08 samples, and bit B sits at the
centre of its cell in the new format. A switch from PR(a,b,a) to PR(a,b,b,a) at T = 1.067
gives a gap of 0.533 samples, and the way back gives 1.600, so a round trip returns the
phase to within one LSB of rounding. With the short gap a word can form five instants,
and the fifth is carried.

``fe_switch_o`` pulses two clocks after the first valid word that leaves the NCO's
next index at or ahead of B - ``FE_LEAD_BITS``, that is,
``(nco_index - (B - FE_LEAD_BITS)) mod 2^16`` below 2^15, once per switch. The compare is
made on the registered index in the clock after the word, so it stays off the loop.
``FE_LEAD_BITS`` is 32. The front end takes 6 clocks to the NCO input and the pulse 2
more, and at D = 1 the NCO makes at most 3.94 bits per clock, so ceil(8 x 3.94) = 32.

The pending period and the pending target must not change while a switch is armed. The
registers lock the pending entry while a switch is in flight. A ``load_active`` or
``switch_now`` in the clock of the word that forms B cancels the switch. That word keeps
the mixed operands it was stepped with, none of its lanes is tagged, and the next word
runs on plain R. A tag already carried into lane 0 is still given.

Working copies
~~~~~~~~~~~~~~

=================  =============  ==============================================================
Event in clock c   Source         Effect
=================  =============  ==============================================================
``load_active``    active entry   N of pipeline R and the target load at the end of c
``switch_now``     pending entry  N of pipeline R and the target load at the end of c, Q, S and
                                  D cleared, armed switch cancelled
word forming B     pending entry  R flips, target loads at the end of c
=================  =============  ==============================================================

The other pipeline's N loads ``cfg_pending_i.nco.period`` at the end of every clock.
After ``load_active`` or ``switch_now`` in clock c the new period reaches the multiples
register in clock c+4 and is first used by a word presented in clock c+5.

Interpolation
-------------

Let word w be presented in clock c(w). The NCO steps it in c(w) and registers, per lane,
the valid bit, n, mu and the tag. In the clock of the next valid word, c(w+1), lane j
selects its four samples from the stream::

    x[-4..-1] = word w-1,  x[0..3] = word w,  x[4], x[5] = lanes 0 and 1 of word w+1

as ``X0..X3 = x[n-1], x[n], x[n+1], x[n+2]``, so an instant in the last sample interval
of the previous word is still interpolated. Samples before the first word after a reset
are zero. The lane then computes::

    d  = mu                                                (0 to 1023)
    A  = X3 - X2 - X1 + X0                                  (12-bit signed)
    B  = -X3 + 3*X2 - X1 - X0                               (13-bit signed)
    u  = d*A + (B << 10)                                    (24-bit signed)
    y  = sat10(X1 + ((d*u + 2^20) >>> 21))

At d = 0 this gives X1, the sample at floor(c_j), and as d approaches 1024 it tends to
X2.

A bit is fresh when any of X0 to X3 is a fresh sample. The history holds the fresh flags
of its samples, and after ``rst_ni`` or the soft reset its zeros count as fresh. The OR is
taken beside the window select and carried through the three Farrow stages with the
sample, so it adds no latency. After a reset the NCO starts at t = 0 with a period of at
least ``NCO_PERIOD_MIN``, so exactly bits 0 to 14 reach the 14 fresh samples of the front
end, and they lie in bit words 0 to 3 at every rate. After a mid-stream restart the fresh
bits are those whose instants fall before sample 15 of the new stream, which can start at
any lane of a bit word. At CD 1x (about 9.3 samples per bit) that is two or three bits,
and at the top rate up to 16.

Compactor
---------

The compactor takes the 0 to 4 samples of one input word per clock, in lane order, after
the samples it already holds. When it then has four or more it sends the first four as
one bit word and keeps the rest, so it holds at most three between clocks and at most
seven within a clock. It never drops or reorders a sample. Each word carries the count
of samples sent before it as its ``index`` (16 bits, wrapping), which equals the NCO
index of its lane 0. A word that holds bit B has ``tag.active`` set, ``tag.lane`` the
position of B in the word and ``tag.mode`` the mode of the request. Each sample keeps
its fresh flag in ``fresh``.

Latency
~~~~~~~

Word w is stepped in c(w), its lanes select their samples in c(w+1), the Farrow lanes
take three clocks and their samples reach the compactor in ``c(w+1) + 4``. When the
compactor completes a word in clock c, ``bit_word_o`` shows it in clock c+1 with
``valid`` high. In every other clock ``bit_word_o`` is zero.

=============================================================  ============  =================
Path                                                           Words         Clocks
=============================================================  ============  =================
``freq`` in clock c to the period of a sample word             0             5
kick in clock c to the word that applies it                    0             2
kick in clock c to the first sample word whose instants move   1 input word  2
sample word stepped by the NCO to its bits in ``bit_word_o``   1 input word  5 plus compaction
=============================================================  ============  =================

At the top rate (D = 1) a kick reaches the bit words after 3 + 1 + 5 = 9 clocks, or about
34 bits, plus up to one clock of compaction.

Clamp pulse
-----------

``clamp_o`` is high in clock c+1 when a valid word was stepped in clock c with an operand
set whose clamp flag is set.

Resets
------

``rst_ni`` and ``soft_rst_i`` return every register to its reset value. t, the index, F,
Q, S, D, both N, both P and R are zero, the target is PR(a,b,a), no switch is armed, the
operands are the plain set of ``NCO_PERIOD_MIN`` and both T registers and multiples hold
``NCO_PERIOD_MIN`` with the clamp flag clear. The sample history is zero and the
compactor holds nothing. Every bit in flight is dropped, including the bits of the last
word before the reset, which were still waiting for the next word. While ``soft_rst_i``
is high, sample words and requests are ignored, and from the clock after it rises
``bit_word_o.valid``, ``switch_ack_o``, ``fe_switch_o`` and ``clamp_o`` stay low.

The first clock after the release is clock 0, and a sample word presented in it is
processed normally. With N = 0 the pipeline in use computes the clamped minimum, so the
words of clocks 3 and 4 raise ``clamp_o``. The registers assert ``load_active`` in clock
0, so the programmed period is used from the word presented in clock 5.

Assertions and proofs
---------------------

Every proof property below also runs as a concurrent assertion in the unit tests, where
``sw_interp_nco`` checks the gap against a model of the last instant taken. Beside them,
``sw_interp_nco`` checks that the operands rise by at least ``NCO_GAP_MIN``, that a
carried tag and a mixed set never meet, that a mixed set sits exactly at B and that B is
ahead of the index while a switch is armed. ``sw_interp`` checks that every lane window
lies within the stream, ``sw_interp_period`` that T stays in the clamp range, and
``sw_interp_compactor`` the held count, its conservation and the order of every 64th
sample. The top also checks the request handshake and that outputs are known.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Method
   * - ``nco``
     - t from ``NCO_TIME_MIN`` to below 28 samples, taken lanes a prefix, every taken
       instant at sample -3 or later, index advance equal to the lanes taken, at most one
       tag, for any periods in the clamp range, any order of switches and commands and
       kicks in steps of 1/64 bit
     - k-induction, depth 4
   * - ``nco_gap``
     - as ``nco``, and t at least ``NCO_GAP_MIN`` behind the last instant taken, rebuilt
       from the lane outputs (their truncated mu can only make the gap look larger), for
       periods in steps of 1/128 sample
     - k-induction, depth 4
   * - ``compactor``
     - samples taken equal samples sent plus samples held, a freely chosen input sample
       leaves once, at the output position given by the samples ahead of it and with its
       value and fresh flag, at most three are held between clocks and seven within one, and word
       indices step by four
     - k-induction, depth 4

The kicks are restricted to steps of 1/64 bit in the NCO proofs, which keeps the
22 x 24 kick product small enough for the solver, and the gap proof also restricts the
periods to steps of 1/128 sample so that it finishes in about 4 minutes. With free periods
the gap proof closes by induction at depth 4 in 13 minutes, and with free kicks the
induction does not finish within 15 minutes. Both proofs let a switch be armed with B
only 9 bits ahead, which covers the unit's own request rule (more than ``FE_LEAD_BITS``
ahead) that ``ArmFarAhead_A`` checks.

Timing
------

The one-cycle loop holds t, the index and the operand register. From t it runs through
the candidate adders (a carry-save stage adds D for the next time), the sign bits that
give k, and the five-way select of the next time, index and operand set, then the clamp
at ``NCO_TIME_MIN`` on the integer bits. The distance to B is formed from registers, so
the choice of the next set only waits for k. The operand sets themselves, the period
pipelines and the kick are feed-forward and end in registers.

The synthesis and placement figures of the unit are on :doc:`../implementation`.

Tests
-----

The tests are file driven. ``dv/units/interp/gen_vectors.py`` holds its own clock-accurate
Python implementation of this page. It writes one stimulus and one expected line per
clock into the build folder, and ``tb_sw_interp`` compares every output in every clock.
Each run prints how often the corner cases occurred (instants per word, four instants
then none, a fifth instant carried, instants in the previous word, kicks limited, t
clamped at the history, switch gaps). The generator also replays its stimulus through
the project model ``sw_model.interp`` and fails when any field of any clock differs,
printing the first five such clocks.

==================  ========================================================================
Test                What it drives
==================  ========================================================================
``interp_burst``    T near the clamp at D = 1 with continuous valid, four instants then none
                    in adjacent clocks, random valid patterns
``interp_rates``    every rate row, rate steps through ``freq`` to both clamps, kicks with
                    bubbles, a word in the first clock after reset, a command switch and a
                    frame-boundary switch
``interp_kick``     negative kicks right after a word's advance, at the top rate and at CD
                    1x with D = 8, up to the gap and history limits
``interp_switch``   frame-boundary switches with the same target and a period ratio of 3, a
                    target change and back at the top rate, a fifth instant carried
``interp_reset``    soft reset and ``rst_ni`` under traffic, with requests in flight and a
                    sample word in the first clock after each reset
==================  ========================================================================

The stimulus sets the fresh flags that the front end sends after every reset,
``load_active`` and ``switch_now`` (14 samples), and a stray flag on about 3 % of the other
words, so every lane position of the window meets a fresh sample.
