Front end
=========

The front end turns the raw ADC codes into the sample stream that the interpolator
works on. Each of the four lanes removes the code offset, subtracts the mode's DC offset
and applies the digital gain. The decimator then averages D consecutive samples and
packs the averages four to a word, and a 15-tap FIR shapes the result at the decimated
rate. Everything is four wide, so at D = 1 a sample word leaves every clock in which an
ADC word arrived, and at D = 8 one leaves for every eight valid ADC words.

The unit is ``sw_front_end`` in ``rtl/front_end`` with the file list
``rtl/front_end/sw_front_end.f``. Its submodules are ``sw_fe_gain`` (one lane of offset
and gain), ``sw_fe_decim`` (averaging and packing), ``sw_fe_fir`` (the FIR) and
``sw_fe_round_sat`` (the rounded shift and clamp shared by the gain stage and the FIR).

Ports
-----

=================  ===  =================  ==================================================
Port               Dir  Type               Meaning
=================  ===  =================  ==================================================
``clk_i``          in   1                  80 MHz clock
``rst_ni``         in   1                  asynchronous reset, active low
``soft_rst_i``     in   1                  datapath soft reset (``CTRL.DP_RESET``),
                                           synchronous, level
``mode_ctrl_i``    in   ``mode_ctrl_t``    ``load_active`` and ``switch_now`` are used
``cfg_active_i``   in   ``mode_cfg_t``     active mode entry, field ``fe``
``cfg_pending_i``  in   ``mode_cfg_t``     pending mode entry, field ``fe``
``adc_i``          in   ``adc_word_t``     ADC word, lane 0 oldest
``fe_switch_i``    in   1                  pulse from the interpolator, switch gain, offset
                                           and FIR to the pending entry
``sample_o``       out  ``sample_word_t``  sample word at the decimated rate
``clip_o``         out  3                  lanes of one ADC word with a code of 0 or 255
=================  ===  =================  ==================================================

Per-mode fields
---------------

====================  ======================  =======================================================
Field (``fe_cfg_t``)  Format                  Meaning
====================  ======================  =======================================================
``gain``              8-bit unsigned, Q2.6    64 is a gain of 1.0, which gives 4 sample LSBs per ADC
                                              LSB
``offset``            8-bit two's complement  DC offset in ADC LSBs, subtracted before the gain
``decim``             ``decim_e``             D = 1, 2, 4 or 8 (codes 0 to 3)
``coef[k]``           10-bit signed, Q1.8     FIR tap k, 256 is 1.0, k = 0 weights the newest sample
====================  ======================  =======================================================

Arithmetic
----------

Samples are numbered in arrival order. Lane l of the j-th valid ADC word since the last
restart (see below) is sample ``4j + l``. All operations are on integers, ``>>>`` is an
arithmetic right shift (floor division by a power of two), and ``clamp(v)`` limits ``v``
to the 10-bit range -512 to 511.

Offset and gain, for each code ``c`` with the working ``gain`` and ``offset``:

.. code-block:: text

   x = c - 128                      signed, -128 .. 127
   d = x - offset                   signed 9 bits, -255 .. 255
   p = d * gain                     signed 18 bits, -65025 .. 65025
   s = clamp((p + 8) >>> 4)         sample, 10 bits

For example, with unity gain (64) and offset 0, code 129 gives ``(64 + 8) >>> 4 = 4``
and code 127 gives ``(-64 + 8) >>> 4 = -4``. With gain 64 the code 0 maps to -512 and
255 to 508. Pinned codes take the same formula, and the clamp keeps the result from
wrapping once the gain or offset pushes them past full scale.

Decimation by ``D = 2^e``, averaged sample ``m`` from gain outputs ``s``:

.. code-block:: text

   a[m] = (s[mD] + s[mD+1] + ... + s[mD+D-1] + D/2) >>> e       (D > 1)
   a[m] = s[m]                                                   (D = 1)

The sum needs 13 bits at D = 8, and the average needs no clamp. Sample word ``w`` after a restart carries ``a[4w]`` to
``a[4w+3]`` in lanes 0 to 3 and therefore holds exactly the gain outputs of valid ADC
words ``wD`` to ``wD + D - 1``. At D = 2, for instance, ADC word 0 gives the averages
of lanes 0 and 1 and of lanes 2 and 3, which become lanes 0 and 1 of the first sample
word, and ADC word 1 fills lanes 2 and 3. At D = 8 the first sample word averages
ADC words 0 and 1 into lane 0, words 2 and 3 into lane 1, and so on.

FIR, output sample ``n`` of the decimated stream ``a``:

.. code-block:: text

   acc  = sum over k = 0 .. 14 of coef[k] * a[n-k]     signed 24 bits
   y[n] = clamp((acc + 128) >>> 8)

``a[n-k]`` is zero for ``n - k < 0``, that is, the history holds zeros after a restart.
Each product fits 20 bits and the sum of 15 fits 23 bits, so the accumulation never
wraps. A unit impulse of 256 (``a = 256, 0, 0, ...``) with coefficient k set to 256
gives ``y[k] = 256``.

The output word carries ``y[4w]`` to ``y[4w+3]`` in lanes 0 to 3 with ``valid`` set.
In every other clock ``sample_o`` is zero with ``valid`` low.

Lane l of word w is sent with ``fresh`` set exactly when ``4w + l < 14``, that is, for the
outputs 0 to 13 after a restart, whose sums reach back into the zero history. The flag does
not look at the coefficients, so the identity on tap 1 still marks all 14 even though only
output 0 takes a zero. A frame-boundary switch (``fe_switch_i``) does not clear the history
and sets no flag.

Valid gating
------------

A clock with ``adc_i.valid`` low is a bubble. It changes no sample count, average, FIR
history or switch marker, and it is not counted on ``clip_o``, so the sample values
depend on the sequence of valid words alone.

Working copies and restarts
---------------------------

The unit works from its own copy of ``gain``, ``offset``, ``decim`` and ``coef``. The
copies load on three events.

===========================  =============  ==============================  ==========================
Event in clock t             Source         Fields                          Effect on the data
===========================  =============  ==============================  ==========================
``mode_ctrl_i.load_active``  active entry   all                             restart
``mode_ctrl_i.switch_now``   pending entry  all                             restart
``fe_switch_i``              pending entry  ``gain``, ``offset``, ``coef``  switch marker, no restart
===========================  =============  ==============================  ==========================

A restart in clock t empties the pipeline. Every word in flight is dropped, the partial
average and packing state is cleared and the FIR history returns to zeros. The ADC
word presented in clock t (when valid) is word 0 of the new stream and is processed
with the new copy. No sample word seen on ``sample_o`` after clock t holds data of an
ADC word presented before clock t. At D = 1 this means ``sample_o`` is invalid in
clocks t+1 to t+5 and carries word 0 in clock t+6, with its four lanes fresh. When both events come in one clock,
``load_active`` wins. The decimation factor changes only here.

``fe_switch_i`` switches gain and offset with no gap. The first valid ADC word
presented in clock t or later (word j) and every later word use the new gain and
offset. The new coefficients apply from the first sample word that holds any sample of
word j, which is sample word ``floor(j / D)`` in the numbering above, and to every FIR
output of that word and later words. The older samples still in the FIR history are
weighted by the new coefficients too. At D > 1 the averages of that word can mix
samples taken with the old and the new gain. For example, at D = 4 with j = 6, ADC
words 4 and 5 are averaged with the old gain, words 6 and 7 with the new one, and the
FIR switches at sample word 1.

The NCO places bit B from the sample stream it sees, so both entries of a frame-boundary
switch must give their FIRs the same group delay. A FIR of another delay moves every bit
after B by the difference, and a bit is lost or repeated at B. The recommended settings
give every row a delay of one sample: the identity is tap 1 at 256, and the low-pass of
the slowest rows is 64, 128, 64 on taps 0 to 2.

A second ``fe_switch_i`` must wait until the first has reached the FIR, that is, until
at least four clocks after the last ADC word of sample word ``floor(j / D)``, which an
assertion checks. Frame-boundary switches are at least one frame apart, far longer. ``fe_switch_i`` in the same clock as a restart is ignored, because
the restart already loads every field.

Resets
------

``rst_ni`` clears every register at once, including the working copies (all zero, so
the gain is 0 until the first load), and every output is low while it is asserted. A
clock with ``soft_rst_i`` high acts like a restart whose own ADC word is ignored, and it
also clears the working copies unless ``load_active`` or ``switch_now`` loads them in
the same clock. While the soft reset lasts no ADC word is accepted, so ``clip_o`` and
``sample_o.valid`` are low from the clock after it rises until the first new word comes
out. The registers assert ``load_active`` in the first clock after either reset ends.
That clock is a restart, so the first ADC word after a reset is word 0 and is processed
normally with the active entry.

Clip count
----------

``clip_o`` is registered. In clock t+1 it holds the number of lanes (0 to 4) of the ADC
word presented in clock t whose code is 0 or 255, when that word was valid and
``soft_rst_i`` was low, and zero otherwise. It does not depend on gain, offset or
decimation.

Latency
-------

The pipeline has six registers: the input register, the gain stage, the decimator
output, the FIR products, the lane sums and the output register.

=============================================  ===========  ==================================================
Case                                           Words        Clocks
=============================================  ===========  ==================================================
ADC word in clock t to its sample word, D = 1  0            6 (``sample_o`` in clock t+6)
sample word w at D > 1                         D ADC words  6 after the last of them (ADC word ``wD + D - 1``)
ADC word to ``clip_o``                         0            1
=============================================  ===========  ==================================================

Assertions and proofs
---------------------

Every module checks that its valid outputs are known and, where it clamps, that the
result lies in -512 to 511 and equals the clamp value whenever the unclamped value is
out of range. The decimator checks that its phase count stays below D and that it
emits exactly one word per D valid input words. The top checks that ``fe_switch_i``
does not arrive while a marker is in flight and that the fresh lanes follow the rule
above. The three proofs below run under
``make formal``, and their properties are concurrent assertions in the modules as well.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Method
   * - ``front_end_decim``
     - one word per D valid inputs (``(out_count << e) + phase == in_count`` modulo
       2^8 since the last restart), phase below D, no word without D inputs
     - k-induction, depth 12
   * - ``front_end_sat``
     - ``sw_fe_round_sat`` and ``sw_fe_gain`` match the exact clamp formula for every
       input (range bound and clamp value)
     - combinational, depth 1
   * - ``front_end_fresh``
     - on the whole unit with free restarts, soft resets, switch markers, valid and
       decimation, lane l of the w-th sample word after the last restart is fresh exactly
       when ``4w + l < 14``, and an idle output carries no flag (data, gain and taps held at
       zero, which the flag does not read)
     - k-induction, depth 16

Verification
------------

The unit testbench ``dv/units/front_end/tb_sw_front_end.sv`` reads a stimulus file with
one clock per line (reset, soft reset, load and switch controls, ADC valid and codes)
and configuration lines that set the active and pending entries, and it compares
``sample_o`` (with its fresh lanes) and ``clip_o`` against the expected file in every clock. The expected
values come from ``dv/units/front_end/gen_vectors.py``, written from this page.

==============  ===========================================================================
Test            Content
==============  ===========================================================================
``fe_clip``     codes pinned at 0 and 255 at several gains and offsets, clip count, bubbles
``fe_decim``    each D with random bubbles and random codes
``fe_fir``      FIR impulse per lane position, random coefficients and data, saturating
                sums
``fe_switch``   ``fe_switch_i`` under traffic at every D, also in a bubble, then a command
                switch
``fe_reset``    soft reset and ``rst_ni`` under traffic, an ADC word in the first clock
                after each, ``fe_switch_i`` cut short by a soft reset
==============  ===========================================================================

Each test runs with ``make test-<name>`` at seed 1 and passes, and the three proofs pass.
