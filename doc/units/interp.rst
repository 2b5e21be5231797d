Interpolator and NCO
====================

The interpolator turns the sample stream from the front end into samples at bit
instants. A 24-bit NCO advances its phase by the step r (bits per input sample) for each
input sample, and every time the phase passes a whole bit it marks a bit instant and the
fraction mu that tells where the instant lies between two samples. One parabolic Farrow
interpolator per lane computes the sample at that instant, and a compactor packs the 0
to 4 results of each input word into dense four-wide bit words. The step follows the
timing loop (a relative frequency and a one-off phase kick), and a frame-boundary mode
switch changes the rate exactly at bit B.

The unit is ``sw_interp`` in ``rtl/interp`` with the file list ``rtl/interp/sw_interp.f``.
Its submodules are ``sw_interp_step`` (step and reciprocal pipeline), ``sw_interp_recip_rom``
(the seed table), ``sw_interp_nco`` (operands and phase accumulator), ``sw_interp_farrow``
(one lane of interpolation) and ``sw_interp_compactor``.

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
     - datapath soft reset, synchronous, level
   * - ``mode_ctrl_i``
     - in
     - ``mode_ctrl_t``
     - ``load_active`` and ``switch_now`` are used
   * - ``cfg_active_i``
     - in
     - ``mode_cfg_t``
     - active entry, fields ``nco.step`` and ``detect.target``
   * - ``cfg_pending_i``
     - in
     - ``mode_cfg_t``
     - pending entry, same fields
   * - ``sample_i``
     - in
     - ``sample_word_t``
     - samples at the decimated rate, lane 0 oldest
   * - ``nco_ctrl_i``
     - in
     - ``nco_ctrl_t``
     - relative frequency and phase kick from the timing loop
   * - ``switch_req_i``
     - in
     - ``switch_req_t``
     - frame-boundary switch, bit B and mode, held until acknowledged
   * - ``switch_ack_o``
     - out
     - 1
     - pulse, the request has been taken
   * - ``fe_switch_o``
     - out
     - 1
     - pulse, the front end loads gain, offset and FIR from the pending entry
   * - ``bit_word_o``
     - out
     - ``bit_word_t``
     - dense word of four samples at bit instants
   * - ``nco_index_o``
     - out
     - 16
     - index that the next bit produced by the NCO will get
   * - ``step_o``
     - out
     - 24
     - step r of the pair in use
   * - ``clamp_o``
     - out
     - 1
     - pulse, a processed word used a clamped step

All outputs come from registers. ``bit_word_o.defect`` is always zero. The parameter
``FE_LEAD_BITS`` (default 32) sets the lead of ``fe_switch_o``, see below.

Step and reciprocal
-------------------

The working copy ``r_nom`` of the nominal step and the frequency register ``F`` (loaded
from ``nco_ctrl_i.freq`` in every clock with ``freq_valid``) give the step::

    P     = r_nom * F                           (24-bit unsigned times 21-bit signed)
    r_raw = r_nom + (P >>> 24)                  (floor, 26-bit signed)
    r     = clamp(r_raw, NCO_STEP_MIN, NCO_STEP_MAX)

``clamped`` is set when ``r_raw`` lies outside the range. With r in range, the reciprocal
``q = floor(2^40 / r)`` (21 bits, 66533 to 1048576) is formed without a divider. We
normalize, take a seed from a 512-entry table, do one Newton step, and correct the result
with the remainder::

    s   = number of leading zeros of r within 24 bits    (0 to 3)
    x   = r << s                                          (2^23 <= x < 2^24)
    y0  = T[(x >> 14) & 511]                              (13 bits)
    T[i] = floor((floor(2^37 / (2^23 + 2^14 * i + 2^13)) + 1) / 2)
    p   = x * y0                                          (below 2^37)
    e   = (2^37 - 1 - p) >> 13                            (24 bits)
    y1  = (y0 * e) >> 10                                  (26 bits)
    q1  = (y1 >> (9 - s)) + 1
    rem = 2^40 - q1 * r
    q   = q1 - 1 if rem < 0, q1 + 1 if rem >= r, else q1

In hardware e is simply the inverted bits 36 to 13 of p. An exhaustive sweep of every r
from ``NCO_STEP_MIN`` to ``NCO_STEP_MAX`` shows that ``y1 >> (9 - s)`` lies between q - 2
and q, so q1 is within one of q and the single correction gives q exactly. The test
``interp_recip`` repeats the sweep on the RTL.

Both results belong together. The NCO uses an (r, q) pair from one computation and
never mixes an r with the q of another r.

Pipeline and timing
~~~~~~~~~~~~~~~~~~~

Clock t is the clock in which a value is on a port or in a register. There are two
rate pipelines, each with its own nominal register (see Mode switching). The one in use
holds ``r_nom``. ``F`` and the nominal registers are updated at the end of a clock, so a ``freq_valid`` in clock t
gives ``F(t+1)``. The step pipeline has six registers (product, step with seed, Newton
product, Newton result, estimate times r, corrected pair), so the pair at its output in
clock t is computed from ``r_nom(t-6)`` and ``F(t-6)``. The NCO operand register adds one
more clock, and a sample word presented in clock t is stepped with the pair of
``r_nom(t-7)`` and ``F(t-7)``. A ``freq_valid`` in clock t therefore first affects a
sample word presented in clock t+8.

The first clock after the release of ``rst_ni`` or ``soft_rst_i`` is clock 0. The
pipeline output holds the reset pair (``NCO_STEP_MIN``, 2^20, not clamped) in clocks 0
to 5. In clock 6 it shows the pair of ``r_nom(0)`` = 0 and ``F(0)`` = 0, which is again
(``NCO_STEP_MIN``, 2^20) but flagged as clamped. The registers assert ``load_active`` in
clock 0, so the programmed step is in use from the sample word presented in clock 8. A
sample word in clock 7 uses the clamped reset pair and raises ``clamp_o``.

``step_o`` in clock t is the step at the pipeline output, the one that a word presented
in clock t+1 uses (before the kick).

Phase kick
~~~~~~~~~~

The kick register K (25-bit signed) collects kicks until a sample word uses them::

    K(t+1) = sat25((word(t) ? 0 : K(t)) + (kick_valid(t) ? kick(t) : 0))

where ``word(t)`` means a valid sample word was presented in clock t. ``switch_now``
and the resets clear K, and a kick in the same clock is dropped. A word presented in
clock t uses K(t) on its lane 0 only::

    r0 = clamp(r + K(t), 0, NCO_STEP_MAX)

Clamping to this range keeps lane 0 from wrapping twice or stepping backwards. A kick in
clock t therefore affects the first valid sample word presented in clock t+1 or later.
A positive kick moves every later bit instant earlier.

Phase accumulator
-----------------

The phase ``phi`` is a 25-bit signed value in -2^23 to 2^24 - 1 in units of 2^-24 bit
(negative only after a backward half-bit step, see below). Bubbles leave it unchanged.
For a valid word the lanes are taken in order, lane 0 first. The description below is
sequential and exact. The RTL forms the four sums ``phi + r0 + j*r`` in parallel, so the
loop is one adder deep.

::

    p = phi, rate = (r, q), I = index
    for lane j = 0..3:
        step = r0 if j == 0 else r of rate
        s = p + step
        if s < 2^24:
            p = s                                      (no bit in this lane)
        else:
            res = s - 2^24                             (0 <= res < 2^24)
            lane j carries bit I with residue res and the q of rate
            p = res
            if a switch is armed and I == B - 1 and the target changes:
                forward:  p = min(res + 2^23, 2^24 - 1)
                backward: p = res - 2^23
            if a switch is armed and I == B:
                p = min((res >> 12) * g, 2^24 - 1)
                rate = pending pair, lane j is tagged, the switch completes
            I = I + 1 (mod 2^16)
    phi = p, index = I

Every step is below 2^24 and p stays below 2^24, so a lane has at most one bit. Note that
a crossing of zero from a negative phase is not a bit.

The fraction of each bit is::

    mu = min((res * q) >> 30, 1023)

A residue is always below the step of its own lane, and q = floor(2^40 / r), so mu only
reaches the saturation on lane 0 when a positive kick made r0 larger than r.

Interpolation
-------------

A bit in lane j of input word w lies between samples m-1 and m, where m = 4w + j counts
input samples, at mu/1024 of a sample before sample m. The lane interpolates with::

    X0 = x[m-2], X1 = x[m-1], X2 = x[m], X3 = x[m+1]
    t  = 1024 - mu                                          (1 to 1024)
    A  = X3 - X2 - X1 + X0                                  (12-bit signed)
    B  = -X3 + 3*X2 - X1 - X0                               (13-bit signed)
    u  = t*A + (B << 10)                                    (24-bit signed)
    y  = sat10(X1 + ((t*u + 2^20) >>> 21))

At t = 1024 this gives X2 and at t = 0 it would give X1. Samples before the first word
after a reset are zero. Lane 3 needs x[4w+4], lane 0 of the next word, so a word is
interpolated only after the next valid word has arrived.

Compactor
---------

The compactor takes the 0 to 4 samples of one input word per clock, in lane order, after
the samples it already holds. When it then has four or more it sends the first four as
one bit word and keeps the rest, so it holds at most three between clocks and at most
seven within a clock. It never drops or reorders a sample. Each word carries the count
of samples sent before it as its ``index`` (16 bits, wrapping), which equals the NCO
index of its lane 0. A word that holds bit B has ``tag.active`` set, ``tag.lane`` the
position of B in the word and ``tag.mode`` the mode of the request.

Timing of the data path
~~~~~~~~~~~~~~~~~~~~~~~

Let word w be presented in clock ``t(w)`` and the next valid word in ``t(w+1)``. The
NCO steps word w in ``t(w)``. The Farrow pipeline for word w starts in ``t(w+1) + 1``
and its samples reach the compactor in clock ``c = t(w+1) + 4``. When the compactor
completes a word in clock c, ``bit_word_o`` shows it in clock c + 1 with ``valid`` high.
In every other clock ``bit_word_o`` is zero. A bit produced by word w thus leaves after
one input word plus 5 clocks at the earliest, and later by as many compactor inputs as
it takes to fill its word.

For the timing loop the two paths from ``nco_ctrl_i`` are:

.. list-table::
   :header-rows: 1

   * - Path
     - Words
     - Clocks
   * - kick in clock t to the phase of a sample word
     - 0
     - 1
   * - ``freq`` in clock t to the step of a sample word
     - 0
     - 8
   * - sample word stepped by the NCO to its bits in ``bit_word_o``
     - 1 input word
     - 5 plus compaction

At the top rate (D = 1) a kick reaches the bit words after 1 + 1 + 5 = 7 clocks, or about
27 bits, plus up to one clock of compaction.

Mode switching
--------------

Working copies
~~~~~~~~~~~~~~

The unit keeps ``r_nom`` and the PR target as working copies.

.. list-table::
   :header-rows: 1

   * - Event in clock t
     - Source
     - Effect
   * - ``load_active``
     - active entry
     - ``r_nom`` and target load at the end of t, K unchanged
   * - ``switch_now``
     - pending entry
     - ``r_nom`` and target load at the end of t, K cleared, armed switch cancelled
   * - wrap of bit B
     - pending entry
     - ``r_nom``, target and pair change within the word

After ``load_active`` or ``switch_now`` in clock t the new pair is in use from the
sample word presented in clock t+8, following the pipeline above.

To switch at bit B without a pipeline gap we run two step pipelines. One works from
``r_nom`` and is in use. The other copies the pending entry's ``nco.step`` every clock
and runs on the same F, so the pending pair is ready when B comes. At B the roles swap.
A third pipeline with F = 0 gives ``qn(t) = floor(2^40 / clamp(r_nom(t-6)))`` (2^20 in
the first clocks after a reset), and every clock the rescale factor is registered as::

    g(t+1) = (clamp(pending nco.step in clock t) * qn(t)) >> 28     (16 bits, 2^-12 units)

g is zero after a reset. Both clamps are to ``NCO_STEP_MIN`` and ``NCO_STEP_MAX``.

The pending step and ``r_nom`` must not change in the 8 clocks before the wrap of B, and
the pending target must not change while a switch is armed. The direction of the
half-bit step is registered one clock ahead of its use, so a target written in the clock
of the wrap of B-1 would not be seen. The registers lock the pending entry while a switch
is in flight, and the framer's lead of ``SWITCH_LEAD_BITS`` keeps B far enough ahead.

Frame-boundary switch
~~~~~~~~~~~~~~~~~~~~~

A request is taken in a clock where ``switch_req_i.valid`` is high, no switch is armed,
``switch_ack_o`` is low and neither a reset, ``load_active`` nor ``switch_now`` is active.
``switch_ack_o`` pulses in the next clock and the switch is armed with B and the mode.
The framer holds the request until it sees the acknowledge and may drop it in the clock
after. B must be ahead of ``nco_index_o`` by more than ``FE_LEAD_BITS`` when the request
is taken. The switch is carried out inside the accumulator as shown above:

- At the wrap of bit B-1, if the pending target differs from the working one, the phase
  is stepped by half a bit. From PR(a,b,a) to PR(a,b,b,a) it is forwards (+2^23, the
  next instant comes half a bit early). From PR(a,b,b,a) to PR(a,b,a) it is backwards
  (-2^23), and the phase may go negative.
- At the wrap of bit B the residue is rescaled by g, the pending pair takes over for the
  rest of the word, ``r_nom`` and the target load from the pending entry and the switch
  is disarmed. Bit B itself uses the old q.

For example, from DVD 1x to CD 8x (both D = 8, r from 0.654 to 0.864) g is 5413, and a
residue of 0.30 bit at B (5033165) becomes ``(5033165 >> 12) * 5413 = 6647164``, 0.396
bit at the new rate.

The forward step cannot always be exact. When res is 2^23 or more, bit B would fall
within the same input sample interval as bit B-1, and one lane carries only one bit. We
then clamp the phase to 2^24 - 1, so bit B comes at the next sample with mu near 1023,
and bit B and later bits sit ``res - 2^23`` late, which the timing loop then removes.
This only happens when the old step is above 0.5.

``fe_switch_o`` pulses two clocks after the first valid word that leaves the NCO's next
index at or ahead of B - ``FE_LEAD_BITS`` (``(nco_index - (B - FE_LEAD_BITS)) mod 2^16``
below 2^15), once per switch. The comparison is made on the registered index in the
clock after the word, which keeps it off the accumulator path. ``FE_LEAD_BITS`` is 32.
The front end takes 6 clocks to the NCO input and the pulse 2 more, and at D = 1 the NCO
makes at most 3.94 bits per clock, so ceil(8 x 3.94) = 32.

Clamp pulse
-----------

``clamp_o`` is high in clock t+1 when a valid word was stepped in clock t with a pair
whose step was clamped, or with r0 clamped on lane 0.

Resets
------

``rst_ni`` and ``soft_rst_i`` return every register to its reset value: phase, index,
kick, frequency, both nominal registers, the target, the armed switch, the pipelines,
the sample history (zeros) and the compactor, which holds nothing afterwards. Every bit
in flight is dropped, including the bits of the last word before the reset, which were
still waiting for the next word. While ``soft_rst_i`` is high, sample words and requests
are ignored, and from the clock after it rises ``bit_word_o.valid``, ``switch_ack_o``,
``fe_switch_o`` and ``clamp_o`` stay low. A sample word presented in
clock 0 after release is processed normally. Its bits use the pair
(``NCO_STEP_MIN``, 2^20), as explained above.

Assertions
----------

``sw_interp_nco`` checks that the phase stays in range, that each lane has at most one
bit, that mu stays below 1024 and that the copies of the pipeline select and of the scale g
agree.
``sw_interp_compactor`` checks the held count and its conservation, and the top checks
the request handshake (valid held until the acknowledge is seen, B ahead of the index
when taken) and that outputs are known.

Proofs
------

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Method
   * - ``compactor``
     - a freely chosen input sample leaves once, at the output position given by the
       samples ahead of it and with its value, at most three are held between clocks and
       seven within one, and word indices step by four
     - bounded model check, depth 24 from reset
   * - ``nco``
     - phase never below -2^23, no lane passes more than one whole bit, mu below 1024
       and at most four bits per word, for any operands in the clamp range
     - k-induction, depth 4

The compactor proof is bounded because the held samples are not visible to the harness,
so plain induction finds unreachable states. The same properties run as concurrent
assertions in the unit tests: ``OneBitPerSample_A`` and ``PhaseInRange_A`` in
``sw_interp_nco``, and ``AtMostSeven_A``, ``Conserved_A`` and ``TrackedInOrder_A`` (every
64th sample followed to its output position) in ``sw_interp_compactor``.

Tests
-----

The tests are file driven. ``dv/units/interp/gen_vectors.py`` is a clock-accurate Python
implementation of this page. It writes one stimulus and one expected line per clock into
the build folder, and ``tb_sw_interp`` compares every output in every clock. Each run
prints how often the corner cases occurred (words with 0 to 4 bits, clamps, half-bit
steps of each kind, negative phase, saturated mu, switches).

.. list-table::
   :header-rows: 1

   * - Test
     - What it drives
   * - ``interp_recip``
     - every r from ``NCO_STEP_MIN`` to ``NCO_STEP_MAX`` through the step pipeline with
       F = 0, checked against floor(2^40 / r) computed in the testbench, then eight values
       outside the range for the clamp (about 10 s)
   * - ``interp_burst``
     - r near 0.985 at D = 1 with continuous valid, four bits then none in adjacent
       clocks, random valid patterns
   * - ``interp_rates``
     - rate steps through ``freq`` and kicks with bubbles at D = 2 and D = 8
   * - ``interp_switch``
     - frame-boundary switches with a rate change and with both target changes
   * - ``interp_reset``
     - soft reset and ``rst_ni`` under traffic, with requests in flight and a sample
       word in the first clock after each reset

Every test above passes with seed 1 (``make test-interp_recip`` and
``make test-interp_burst`` and so on). The recipe builds with Verilator assertions on.

Timing
------

In the RTL the rescale ``(res >> 12) * g`` is not formed from the residue itself. The
upper half of a plain residue is ``(phi >>> 12) + (o >> 12) + c - 4096 * w``, where o is
the lane offset, c the carry out of the lower 12 bits of the plain sum and w its whole
bits. The products ``(phi >>> 12) * g`` and ``(o >> 12) * g`` come from registers and run
beside the plain adders, and one multi-operand adder then gives the rescaled residue (a
stepped residue adds or subtracts 2048 g, and a residue after a clamped step uses the
product of the top value). The lanes after B add their pending multiple in the same
adder. The residue and the reciprocal of each lane are chosen in the clock after the
word, from held candidates and a kind flag. The pipeline select and g are kept in 19 and
9 register copies, because one flop driving several hundred loads costs 4 to 6 ns before
placement. The step direction is registered from the next target, and a load or switch
command in the clock of a word selects the plain results at the end of the lane logic.
None of this changes a result on this page.

``syn/synth.sh sw_interp rtl/interp/sw_interp.f`` gives these figures at the slow corner
before placement:

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells
     - Setup slack
     - Worst path
   * - previous version
     - 188,912
     - -18.58 ns
     - pipeline select through the lane layers into the index register
   * - this version
     - 175,050
     - -12.03 ns
     - a copy of the pipeline select through the lane offsets, the plain sums, the lane
       layers and the bit count into the index register

The unit does not meet 80 MHz. Before placement the flow times the buffer chains that ABC
builds on nets with many loads, and these dominate. On an intermediate netlist of this
work OpenROAD's ``remove_buffers`` took out 89,381 of 176,689 cells, and 15.0 ns of the
21.2 ns worst path were buffers. A late signal that selects a wide word, or a flop that
feeds several multipliers, costs roughly 0.1 ns per load, so the RTL keeps such fanouts
small.

Worst setup slack per group of endpoints, from the same netlist and constraints. The
buffer chains vary between runs, and the Farrow lanes, which this work did not change,
measured +0.19 ns on the netlist before the last small change.

.. list-table::
   :header-rows: 1

   * - Endpoints
     - Worst slack
   * - phase, index and held lane results of the NCO (the phase loop)
     - -12.03 ns
   * - NCO operand registers (kick to lane 0 offset)
     - -8.22 ns
   * - copies of the scale g (pending step times nominal reciprocal)
     - -6.88 ns
   * - rate step pipelines
     - -6.37 ns
   * - mu registers (residue times reciprocal)
     - -5.86 ns
   * - nominal reciprocal pipeline
     - -3.70 ns
   * - Farrow lanes
     - -2.66 ns
   * - compactor
     - +4.38 ns

Closing the remaining paths needs changes of latency on this page, which we have not
made yet. Every 24 x 21 product in one stage fails (mu, the step pipelines and g), so
each needs two stages: mu adds one clock between a word and its bits, and the step
pipelines go from 6 to about 10 clocks. The kick needs a register before the operand
stage (one more clock). In the loop, ``(phi >>> 12) * g`` is still a multiply in the
loop clock and must become a register that follows the phase by adders, which needs g
to be stable for a few more clocks before B than the 8 stated above. With the mu stage
and the kick register the kick path at D = 1 grows from 7 to 9 clocks, and the timing
loop grows from about 54 to about 62 bits, still within its budget of 64 bits at the top
rate.

The gate-level run of the unit tests (Yosys netlist in Verilator) was made on the
previous RTL and has not been repeated on this one.
