Sync, framer and output packer
==============================

The framer turns the decided NRZ levels into channel transitions, looks for the sync
pattern in every bit position, tracks the frame structure once the timing loop is in
TRACK, keeps it through HOLD, and packs the transitions into 32-bit output words for the
output FIFO. It never stalls. Every input bit leaves in exactly one output word, except
the surplus bits that a late slip drops, and the filled bits of an early slip are added as
erased zeros.

Every framing decision is made at the front of the unit, where the correlators see a sync
as soon as its last transition arrives, and applied at the back, after a word-gated delay
line of 72 words. The delay line is long enough that a decision about a bit always
reaches the back before the bit does, even when the framer has to wait for the end of a
255-bit window to know whether a sync was late or missing. The front hands each decision
to the back as a boundary record, and the back marks each bit as kept, dropped, the last
bit of a packet or the first bit of a packet. The packer then cuts packets into words.

The framer erases every bit unless the framing is confirmed (see `Confirmation`_) and
the lock-quality verdict of its window has passed (see `Quality verdicts`_). A frame
that the framing cannot prove aligned at both ends carries ``frame_error`` on its last
word, so the ECC can treat the whole frame as erased.

The unit is ``sw_framer`` in ``rtl/framer`` with the file list ``rtl/framer/sw_framer.f``.
Its submodules are ``sw_framer_copies`` (working copies), ``sw_framer_corr`` (four
correlators), ``sw_framer_ctrl`` (framing state, sync events and switch request),
``sw_framer_mark`` (boundary records and bit marks), ``sw_framer_verdict`` (queue of
quality verdicts), ``sw_framer_packer`` (bit queue and word former), and the shared
``sw_word_delay``, ``sw_flop_fifo`` and ``sw_cfg_shadow`` from ``rtl/common``. The record
FIFO of ``sw_framer_mark``, the verdict queue and the close FIFO of ``sw_framer_packer``
are ``sw_flop_fifo`` instances.

Ports
-----

=====================  ===  =====================  ===========================================================
Port                   Dir  Type                   Meaning
=====================  ===  =====================  ===========================================================
``clk_i``              in   1                      80 MHz clock
``rst_ni``             in   1                      asynchronous reset, active low
``soft_rst_i``         in   1                      datapath soft reset (``CTRL.DP_RESET``), synchronous, level
``mode_ctrl_i``        in   ``mode_ctrl_t``        ``load_active``, ``switch_now``, ``frame_switch_armed`` and
                                                   ``pending_mode`` are used
``cfg_active_i``       in   ``mode_cfg_t``         decoded active entry, the ``framer`` fields
``cfg_pending_i``      in   ``mode_cfg_t``         decoded pending entry, the ``framer`` fields
``detect_i``           in   ``detect_word_t``      NRZ levels, per-lane erasures (threshold path and defect
                                                   detector), index of lane 0 and switch tag
``word_kind_valid_i``  in   1                      a kind comes with the word on ``detect_i``, high only with
                                                   a valid word
``word_kind_i``        in   ``lock_state_e``       kind of that word, the lock state after the timing loop's
                                                   step for it
``verdict_i``          in   ``quality_verdict_t``  verdict of one lock-quality window from ``sw_lqc``
``nco_index_i``        in   16                     index of the next bit the NCO will produce
``switch_req_o``       out  ``switch_req_t``       frame-boundary switch request, held until acknowledged
``switch_ack_i``       in   1                      the interpolator took the request
``out_valid_o``        out  1                      an output word is on ``out_word_o``, at most one per clock
``out_word_o``         out  ``out_word_t``         output word for the FIFO
``sync_o``             out  ``sync_event_t``       sync event for the timing loop, one clock per event
``frame_locked_o``     out  1                      level, the framer is framed
``frame_confirmed_o``  out  1                      level, framed and confirmed (for ``STATUS``)
``sync_found_o``       out  1                      pulse, a sync was accepted in TRACK
``sync_inserted_o``    out  1                      pulse, the flywheel inserted a missed sync
``frame_lost_o``       out  1                      pulse, frame lock was dropped
``slip_o``             out  1                      pulse, a sync was accepted off its expected position
``switch_done_o``      out  1                      pulse, the tagged word of a frame-boundary switch left
                                                   the framer
=====================  ===  =====================  ===========================================================

Mode fields
-----------

The framer uses these fields of ``framer_cfg_t``, each held in a working copy (see `Mode
switching`_).

==================  =====  ==================================================================
Field               Width  Use
==================  =====  ==================================================================
``pattern``         32     sync transitions, bit 0 is the first transmitted transition of the
                           sync
``mask``            32     bit j set means transition j of the sync is compared
``sync_len``        6      sync length L in transitions. 0 turns the correlators off, and
                           values above 32 act as 32.
``tolerance``       4      largest Hamming distance that still matches
``window``          8      w, bits either side of the expected sync start where a sync is
                           accepted
``miss_limit``      4      consecutive missed syncs that drop frame lock, 0 means never
``frame_len``       16     frame length in bits, from one sync start to the next
``acq_run_a``       5      a, first run of the acquisition run pair in bits, 0 turns the run
                           detector off
``acq_run_b``       5      b, second run of the pair in bits
``acq_run_tol``     2      largest difference in bits between a measured run and a or b that
                           still matches
``acq_run_offset``  6      bits from the sync start to the transition between the two runs
==================  =====  ==================================================================

The mode table must keep ``frame_len`` at least ``2 * window + 128``. Every supported
format meets this (the shortest frame is 588 bits). The unit does not check the rule, and
framing with shorter frames is not specified.

For example, the CD frame sync is the transition sequence ``1 0000000000 1 0000000000 1 0``
(24 bits), programmed as ``pattern`` = 0x00400801, ``mask`` = 0x00FFFFFF and
``sync_len`` = 24. The recommended CD ``tolerance`` is 0, because legal CD data can lie
one transition from the sync (runs of 8, 3 and 11 bits give
``100000001001000000000010``), and with a tolerance of 1 a lone match on such data starts
a frame without any flag. The recommended DVD ``tolerance`` is 0 for the same reason:
legal DVD data can split the 14T run of the sync into 9T and 5T (runs of 4, 5, 9, 5, 4
and 4 bits give ``10001000010000000010000100010001``), one transition from the sync.
The recommended BD and archive ``tolerance`` is 1. Joint rule 1 allows up to 3 with the
32 care bits of their sync, but legal d = 1 data can lie two transitions from a sync of
two 9T runs, so with 2 the framer can start framing on data. Such a framing is never
confirmed, and the real syncs are ignored until the miss limit drops it. On the lock
streams of BD4 and ARC (seeds 30 to 35, 20,000 bits, on the model) a tolerance of 2
framed one BD4 stream on data (seed 30), and its first unflagged bit came at 11,810
instead of 4,082.

When the run detector is on, the mode table must keep ``acq_run_offset + acq_run_b +
acq_run_tol`` at most ``L - 1``, so that every run match is seen within the sync's own
length. The DVD sync (runs 4T, 5T, 14T, 4T, 4T) uses a = 14, b = 4, ``acq_run_tol`` = 1
and an offset of 23, because its 14T run starts 9 bits and ends 23 bits into the sync.
CD, BD and the archive format leave the run detector off.

Bit indices and transitions
---------------------------

Lane j of an input word holds bit ``n = index + j``. All index arithmetic is modulo 2^16,
and ``sd(a, b)`` is ``(a - b) mod 2^16`` read as a 16-bit two's complement number, so
``sd(a, b) >= 0`` means a is at or after b. Words are accepted in every clock in which
``detect_i.valid`` is high and ``soft_rst_i`` and ``mode_ctrl_i.switch_now`` are low.
Bubbles advance nothing. Consecutive accepted words must carry consecutive indices
(``index`` grows by 4), which the compactor guarantees.

The framer keeps the level and erasure of the last bit it saw, ``b_prev`` and ``e_prev``,
which reset to 0 and 1. For an accepted word with levels b[j] and erasures e[j]::

    t[0] = b[0] xor b_prev        te[0] = e[0] or e_prev
    t[j] = b[j] xor b[j-1]        te[j] = e[j] or e[j-1]      (j = 1, 2, 3)
    b_prev := b[3]                e_prev := e[3]

So the first transition after a reset or a command switch uses a previous level of 0 and
is erased. Bits from outside TRACK arrive already erased from the detector. The erasures
that the framer adds (slip fill, confirmation and quality verdicts) are applied at the back.

Sync correlators
----------------

The correlator of lane j asks whether a sync ends at bit n = index + j, that is, whether
a sync starts at ``s = n - L + 1``. With ``L = min(sync_len, 32)`` and pattern bit i
compared with transition t[s + i]::

    care  = mask & (2^L - 1)
    dist  = popcount( (pattern xor t[s .. s+L-1]) & care )
    match = (L != 0) and (dist <= tolerance)

A window that reaches back before the first transition after a reset or command switch
never matches. Erasures play no part in matching, because every bit outside TRACK is
erased and acquisition must still find syncs. A sync matches whatever the polarity of the
recorded levels, because the pattern is made of transitions.

Acquisition run detector
------------------------

At a 2 % rate error the loop gains or loses a bit inside most 32-bit syncs, so an exact
pattern fails during acquisition. The run detector looks only for the sync's longest run
and its neighbour, measured with a tolerance in length.

It keeps two run lengths, ``run_cur`` (bits since the last transition, counting the bit
of that transition) and ``run_prev`` (the run before it). Both are 6 bits, saturate at
63 and reset to 63 on ``rst_ni``, ``soft_rst_i`` and ``switch_now``. For bit n = index + j
with transition t[j], using the fields that hold for bit n:

- When t[j] = 1, bit n is a run match when ``acq_run_a`` is not 0,
  ``|run_prev - a| <= tol`` and ``|run_cur - b| <= tol``. Its start is
  ``(n - run_cur - acq_run_offset) mod 2^16`` and its length is the L of that lane. Then
  ``run_prev = run_cur`` and ``run_cur = 1``.
- When t[j] = 0, ``run_cur = min(run_cur + 1, 63)``.

A saturated count never matches, so the first two runs after a reset are never taken.
For a clean DVD sync starting at s the match is at bit s + 27 and its start is s, the
same start as the correlator gives.

Word kinds
----------

Every word is judged by the lock state that held for that word. The timing loop steps its
state machine once per decision word and sends the state after that step, restarts
included, down a word-gated line beside the decisions (:doc:`timing_loop`, Word
kinds). The kind therefore arrives on ``word_kind_i`` with ``word_kind_valid_i`` high in
the clock in which the defect detector delivers the same word on ``detect_i``, and the
framer keeps it with the word through its pipeline. Nothing in the framer reads the
loop's present state.

A word of kind LOCK_TRACK is a tracking word, one of kind LOCK_HOLD is a holding word,
and one of any other kind (FREQ_ACQ, PHASE_ACQ or HOLD_EXPIRED) is an acquisition word.
A word that arrives without a kind is an acquisition word as well. At the top level that
happens only to the first 12 words after ``rst_ni`` or ``soft_rst_i``, while the loop's
line is still empty. A restart or a command switch does not empty the line, so the words
already in flight keep their kinds.

For example, with the Viterbi detector selected the decisions reach the framer tens of
bits after the timing loop processed the same samples. If the loop holds decision words
10,006 to 10,140 through a dropout, exactly those words are holding words here and word
10,141 is a tracking word again, although the loop left HOLD long before word 10,141
reaches the framer.

Below, "searching" and "framed" always mean the framing state before the word.

A word follows the acquisition rules when it is an acquisition word, or a holding word
while searching. Its match stream is the run detector's matches when ``acq_run_a`` is not
0, and the correlators' matches otherwise. Every other word takes its match stream from
the correlators. The stream of a word is the list M of its matching lanes in lane order,
each with a start s and a length L.

Neighbours
----------

Two matches whose starts lie less than the sync's own length apart cannot both be syncs,
and either may be the real one. For example, an 11T data run just before the CD sync
matches the CD pattern exactly, 11 bits before the sync itself. Such a pair is dropped:
it starts no frame and gives no acquisition event, so stage 2 of the frequency detector
never sees a false distance.

The framer keeps the start of the last match of any stream, ``last_match``, and at most
one pending match P with its start, length, kind and two flags, ``near`` and
``eligible``. Both are cleared by ``rst_ni``, ``soft_rst_i`` and ``switch_now``. For every
accepted word, in this order:

1. If P exists and M is not empty, P becomes near when ``sd(s, P.start) < P.L`` for the
   first match of M.
2. If P exists and M is not empty or ``sd(index + 3, P.start) >= 2 P.L - 2``, P is
   resolved in this word and leaves the register.
3. If M is not empty, its last match becomes the new P. It is near when there is a
   previous match (the one before it in M, or ``last_match`` when it is the only one)
   and ``sd(s, previous) < L``. ``last_match`` takes its start. The other matches of M
   are dropped, because they lie within 3 bits of it.
4. The kind of the new P is *report* when the word follows the acquisition rules,
   *frame* for a tracking word while searching, and *none* otherwise. It is eligible when
   the framer is searching before the word and there is no guard or ``sd(s, G) >= 0``
   (the guard G is set when frame lock is lost, see `Through a defect`_).

So a match is resolved once every start up to ``P.start + P.L - 1`` has been correlated,
or earlier at the next match. A resolved match that is not near acts by its kind and by
the word that resolves it. A *frame* or *report* match that resolves in a tracking word
while searching starts framing if it is eligible. Any other *report* match gives an
acquisition event. A near match, and every match of kind *none*, is dropped.

A *report* match can start framing because TRACK often begins between the last bit of a
sync and the word that resolves it. In ``top_defect_acquire_BD2`` the loop enters TRACK
with word 1,304, while the sync at 1,252 ends at 1,283 and resolves at 1,314. Framing
starts there, a frame earlier than if it had to wait for the sync at 3,184. This is safe
because a framing start is never taken as proof of alignment (see `What a clean frame
proves`_). A match in the word that loses frame lock is never eligible, because its start
can lie before the new guard or even before the end of the lost frame.

Sync events
-----------

At most one event per word is reported on ``sync_o``, four clocks after the word: an
acquisition event for a resolved *report* match that is not near, a framing start, a
slip, or the acceptance of a held sync at d = 0. Inserted syncs give none. These
never meet in one word. An event carries ``index`` = the start s of its match,
``distance`` = ``(s - s_prev) mod 2^16`` where ``s_prev`` is the index of the previous
event, and ``first`` = 1 when there was no previous event since the last reset or command
switch. With ``first`` = 1, ``s_prev`` is 0, so ``distance`` is s itself. Distances wrap
after 65,535 bits, and the timing loop discards distances outside its capture range.

Framing
-------

Normal operation
~~~~~~~~~~~~~~~~

The framer is either searching or framed, and it starts searching. The rules work on
whole words after the neighbour steps above, and inside a word the lowest lane wins. For
the window rules each lane j has its correlator start ``s_j = index + j - L + 1`` (with
the L that applies to that lane).

While searching, framing starts in a tracking word in which a *frame* or *report* match
P resolves, is not near and is eligible. The new frame starts at P.start, E (the
expected start of the next frame) becomes ``P.start + frame_len``, the miss count becomes
0, ``sync_found_o`` pulses and an event is reported. A match therefore starts framing only
when no other match lies within its own length on either side, which costs at most
``2 L - 2`` bits of waiting.

While framed, lane j of a tracking word is a candidate when its correlator matches and
``d_j = sd(s_j, E)`` lies in ``[-w, w]``. The lowest candidate is accepted. Its sync
starts the next frame, E becomes ``s_j + frame_len``, the miss count becomes 0,
``sync_found_o`` pulses and an event is reported. If ``d_j`` is not 0 the sync is a slip,
``slip_o`` pulses and the sync is accepted in the word that shows it. Matches outside the
window are ignored.

A candidate at d = 0 is held instead, until every start up to ``E + L - 1`` has been
correlated, because a match within L bits on either side makes it ambiguous. For example,
the CD sync followed by an 11T data run holds the transitions at E, E + 11, E + 22 and
E + 33, and so does an 11T data run followed by the sync at E + 11. The same pattern
appears when a frame 11 bits short puts the real sync at E - 11 and the next frame opens
with an 11T run. The held sync is resolved like a pending match, using the correlator
matches of every framed word. It becomes near when an earlier match of its word, or
``last_match``, starts less than L bits before E, or when a later match starts less than
L bits after E. It is resolved in the word that shows the next match after it, or in the
word with ``sd(index + 3, E) >= 2 L - 2``, whichever comes first.
While it is held the framer takes no other candidate, counts no miss and inserts no sync.
When it resolves the sync at E is accepted as above with d = 0, in a tracking or a
holding word. A near sync confirms nothing and closes its frame with ``frame_error``
(see `Frame errors`_). An acquisition word before the resolution loses frame lock as
usual.

A framed tracking word without a candidate but with ``sd(s_3, E) >= w`` has seen every
start in the window, so the sync is missed. The miss count is incremented (saturating at
15). If ``miss_limit`` is not 0 and the count has reached ``miss_limit``, frame lock is
lost. Otherwise the flywheel inserts the sync: the next frame starts at E, E grows by
``frame_len`` and ``sync_inserted_o`` pulses.

Through a defect
~~~~~~~~~~~~~~~~

A holding word while framed takes no slip, but the flywheel keeps running. A candidate at
d = 0 is still held as in a tracking word, and a held sync is resolved in tracking and
holding words alike. When it is accepted the miss count becomes 0. We need this because
the timing loop can start its hold a few words before the first defective bit reaches the
decisions, so a clean sync just ahead of a dropout may end in a holding word. In
``top_held_sync_hold_40_BD2`` the hold starts 11 bits ahead of the dropout, over the last
bits of a sync at d = 0. That sync is the only proof of the flywheel position after a
missed sync, and without it the frame after the dropout would leave with ``frame_error``.
Noise inside the defect that matches within L bits of the expected start only makes the
held sync near, which flags the frames on both sides of it. A noise match exactly at E
without a neighbour is as unlikely as a data match there in TRACK, and it misleads only
when the flywheel is off as well.

When no sync is held and ``sd(s_3, E) >= w``, the sync is inserted as above (record with
``error``, E grows by ``frame_len``, ``sync_inserted_o`` pulses) and the miss count is
left as it is. The first tracking word after HOLD takes up the window rules with the E
and miss count that HOLD left, so a window that HOLD cut in two is still searched in its
remaining part. The bits of the defect arrive erased from the defect detector and pass
through unchanged.

Frame lock is lost in two cases: the miss limit above, and any acquisition word while
framed (the lock left TRACK and HOLD, for example on HOLD_EXPIRED or a loss of lock).
The frame in progress still ends at E, with no fill and no drop. The framer goes back
to searching, sets the guard ``G = E + 8``, clears the miss count and pulses
``frame_lost_o``. The guard is cleared after any word with ``sd(s_3, G) >= 0``. It keeps
a new frame from starting within 8 bits of the end of the lost one, so the back of the
unit never sees two packet boundaries in one word.

``frame_locked_o`` is high while framed. The ``frame_len``, ``window`` and
``miss_limit`` used for a word are those of its working copy.

Slips
~~~~~

A slip keeps every frame exactly ``frame_len`` bits long. The frame that ends at the
slipped sync is the slipped frame:

- A sync early by ``|d|`` bits (d < 0) ends the slipped frame at its last real bit
  ``s - 1`` and fills it up to ``frame_len`` with ``|d|`` erased bits (data 0, erasure 1)
  at its end.
- A sync late by d bits (d > 0) ends the slipped frame after ``frame_len`` bits, at
  ``E - 1``, and drops the d surplus bits ``E .. s - 1``.

In both cases the next frame starts at bit 0 of a new word with the slipped sync as its
first bit. The ``slip`` flag is set on the last word of the slipped frame.

For example, with a 588-bit frame starting at index 1000 (E = 1588) and a window of 8, a
sync found at 1585 gives a frame of the 585 bits 1000 to 1584 plus 3 fill bits, and the
next frame starts at 1585. A sync found at 1591 gives the 588 bits 1000 to 1587, bits
1588 to 1590 are dropped, and the next frame starts at 1591. A sync at 1597 is outside
the window, so the flywheel inserts a frame start at 1588.

Confirmation
~~~~~~~~~~~~

A single match starts framing, and on data that happens to look like the sync it starts
a frame in the wrong place, so a new framing stays unconfirmed until the flywheel agrees
with the data. The front keeps a flag ``confirmed``. It is set by a sync accepted at
d = 0 that is not near, and cleared by ``rst_ni``, ``soft_rst_i``,
``switch_now`` and every loss of frame lock. A framing start, a slip, an inserted sync
and a frame-boundary switch leave it as it is. ``aligned`` (see `Frame errors`_) follows
a stricter rule and decides the frame flag. ``frame_confirmed_o`` is high while the
framer is framed and confirmed. It describes the front, so it leads the output by the
delay line.

Every record carries the value of ``confirmed`` that holds from its bit N on, and the back
erases every bit of a packet whose record has ``confirmed`` = 0 (see `Unconfirmed
bits`_). The confirming sync's own record is the first with ``confirmed`` = 1, so the rule
erases nothing from that sync's first bit on.

For example, a CD framing (588-bit frames) starts at bit 1000. The sync at 1588 is found
at d = 0, so bits 1000 to 1587 leave erased and bit 1588 on leave as the detector marked
them. Had the sync at 1588 been missed, the flywheel would insert it, the frame 1588 to
2175 would leave erased too, and confirmation would wait for a found sync at 2176. A
false first match on data is never confirmed, because its flywheel positions hold no
sync, so it runs into the miss limit with every bit erased.

Frame errors
~~~~~~~~~~~~

A frame can leave misaligned with none of its bits erased, so the last word of a frame
carries ``frame_error`` whenever the framing gives no proof that the frame starts and ends
where the data does. The flag is the ``error`` field of the record that closes the frame.
Every other word carries 0.

The front keeps a flag ``aligned``, which says that the flywheel position has been proven
by a sync found exactly where it was expected and nothing has put it in doubt since. It is
set by a sync accepted at d = 0 that is not near, and cleared by a framing start, a near
sync, a slip, a sync inserted in a tracking word, every loss of frame lock, ``rst_ni``,
``soft_rst_i`` and ``switch_now``. A sync inserted in a holding word leaves it as it is,
because the flywheel keeps its phase through a defect. A frame-boundary switch leaves it
as it is too.

A frame leaves without ``frame_error`` only when it is closed by a sync accepted at d = 0
that is not near, while ``aligned`` was already set. Every other close sets the flag:

- a slip, because the frame did not end where the flywheel expected,
- a sync inserted in a tracking word, because the sync was not found,
- a sync inserted in a holding word, because the bits before the defect cannot be judged
  (a slip of the loop just before the defect would go unseen),
- a loss of frame lock,
- a near sync at d = 0, because the real sync may be its neighbour,
- a sync at d = 0 that closes a frame opened without proof, that is, by a framing start,
  a slip, a near sync or an inserted sync in a tracking word. A found end does not prove
  such a start, because a frame transmitted 8 bits long after a missed sync and one 8 bits short later
  bring the sync back to the flywheel position with the frame between 8 bits off.

For example, a BD frame (1932 bits) whose closing sync is lost in a dropout leaves with
``frame_error``, and the bits after the dropout belong to the next frame, which starts at
the inserted sync, keeps ``aligned`` and leaves unflagged when its own sync is found at
d = 0. A sync that is still found at d = 0 in the holding words closes its frame as in
TRACK. That happens under a dropout to 0.1 of the signal which the detector still slices
(``top_dropout_sync_BD4``), or to a sync whose transitions the dropout changes no more
than the tolerance allows. What this costs is the frame before a defect that hides a
sync, and one more frame after every slip or missed sync outside a defect, which the ECC
treats as erased. A sync with a neighbour match costs the two frames on either side of
it. On CD that is every sync with an 11T data run next to it. The bits after a defect
resume as before. A frame length error that lies wholly inside a defect and is undone by
the next frame is not seen, because the flywheel is trusted through the defect so that a
dropout over one sync flags no bit after it.

What a clean frame proves
~~~~~~~~~~~~~~~~~~~~~~~~~

A misframed frame must never leave unflagged, so every frame that the flywheel cannot
prove aligned at both ends carries ``frame_error`` or is erased. The framer meets this
with the stronger rule below, which ``framer_proven`` checks with free word kinds.

A frame closes without ``frame_error`` only when all of these hold:

- its closing sync is accepted at d = 0, exactly ``frame_len`` bits after the frame's first
  bit,
- its start is proven, that is, it is a sync accepted at d = 0, or a sync inserted in a
  holding word after a frame whose start was proven,
- neither the closing sync nor the last sync accepted at d = 0 before it (the one that
  proved the start) has another match less than L bits away on either side,
- no acquisition word came between the record that opened the frame and the one that
  closes it.

A framing start is never a proven start, and the frame it opens is unconfirmed, so all of
its bits leave erased. That is why it does not matter whether the match that started
framing came from acquisition words, in which the loop may still slip a bit. If it did
slip, the sync one frame later is found off d = 0 (a slip, which clears ``aligned``), or
lies within L bits of a data match at E (near), and either way nothing is confirmed.
Only data matches exactly at E and one frame later, each without a neighbour and with
the real syncs beside them missed, could mislead, and a false first match in TRACK needs
the same.

The decision that closes a frame must reach the back before the frame's last bit E - 1.
The latest decision is a missed sync (or a slip at d = w), made in the word holding bit
E + w + L - 1. With the largest window (w = 255) and L = 32 that is bit E + 286, at most
``ceil((w + L) / 4)`` = 72 words after the word holding E - 1, which the 72-word delay
line covers. A held sync at d = 0 is resolved by the word holding bit E + 2 L - 2, at most
E + 62, which is earlier. The packer emits the last word only after it has taken bit
E - 1, so the flag never needs to be added to a word already sent.

Boundary records
~~~~~~~~~~~~~~~~

Every framing decision that ends or starts a packet produces one record
``(X, N, F, slip, framed, found, error, confirmed)``. Kept bits before X belong to the old
packet, the bits ``X .. N - 1`` are dropped, F fill bits are added to the old packet, and
bit N is the first bit of the new packet, which is a frame when ``framed`` is 1. ``slip``
and ``error`` flag the last word of the old packet, and ``confirmed`` holds for the new
packet. C is the ``confirmed`` flag before the word.

==================================  ===  ===  ===  ====  ======  =====  =====  =========
Decision                            X    N    F    slip  framed  found  error  confirmed
==================================  ===  ===  ===  ====  ======  =====  =====  =========
framing starts at s                 s    s    0    0     1       1      0      0
sync accepted at d = 0              E    E    0    0     1       1      Z      Y
sync accepted at d < 0              s    s    -d   1     1       1      1      C
sync accepted at d > 0              E    s    0    1     1       1      1      C
sync inserted in a tracking word    E    E    0    0     1       0      1      C
sync inserted in a holding word     E    E    0    0     1       0      1      C
frame lock lost                     E    E    0    0     0       0      1      0
==================================  ===  ===  ===  ====  ======  =====  =====  =========

In the table, Z is 0 for a sync that is not near while ``aligned`` was set and 1 otherwise,
and Y is 1 for a sync that is not near and C otherwise.

Records are applied in order. At the back, lane j of a word (bit i = index + j) is
compared with the oldest record that is not yet applied:

- bit i is the last bit of the old packet when ``i = X - 1``,
- bit i is dropped when ``(i - X) mod 2^16 < (N - X) mod 2^16``,
- bit i starts the new packet when ``i = N``, and the record is then applied. Later lanes
  of the same word are not compared with the next record.

When the old packet holds no bit (framing starts on the very first bit after a reset),
nothing is closed.

Packing
-------

The packer cuts the kept bits into packets. A packet is a frame or a run of unframed
bits. The first packet after a reset or a command switch is unframed. Each record closes
the packet in progress at its last bit, appends F fill bits, and starts the next packet
at bit N.

Each packet is cut into words of 32 bits from its first bit, bit 0 of a word being the
earliest. Words are emitted in order, at most one per clock. The last word of a closed
packet may be short. It carries ``last`` = 1 and ``count`` = the number of bits in it (1
to 32), and its positions from ``count`` up hold data 0 and erasure 0. Every other word
carries ``count`` = 32 and ``last`` = 0. A packet in progress only emits full words, so
unframed bits leave as full 32-bit words without frame flags, and the unframed run ends
with a short word with ``last`` = 1 when a frame starts.

================================  =====================================================================
Field                             Value
================================  =====================================================================
``data[p]``, ``user.erase[p]``    transition and its erasure after the rules of `Erasures at the
                                  back`_, or 0 and 1 for fill
``user.frame_start``              first word of a frame
``user.sync_found``               first word of a frame whose record has ``found`` = 1
``user.slip``                     last word of a packet closed by a record with ``slip`` = 1
``user.frame_error``              last word of a packet closed by a record with ``error`` = 1
``user.discontinuity``            first word emitted after a soft reset or a command switch
``user.count``                    bits in the word, 32 unless ``last``
``last``                          last word of a closed packet
================================  =====================================================================

A frame therefore always holds exactly ``frame_len`` bits, counting fill and not counting
dropped bits. Its words are ``ceil(frame_len / 32)``, and its last word has ``count =
frame_len - 32 * (ceil(frame_len / 32) - 1)``. For a 588-bit CD frame that is 19 words,
the last one with 12 bits.

Erasures at the back
--------------------

The back adds two erasures to the one each bit brings from the detector (``te`` under
`Bit indices and transitions`_). Both are decided per bit index, so the words and clocks
in which records and verdicts arrive make no difference as long as they arrive in time.

Unconfirmed bits
~~~~~~~~~~~~~~~~

The back keeps its own copy of ``confirmed``, which is 0 after ``rst_ni``, ``soft_rst_i``
and ``switch_now``. When a record is applied at bit N, bit N and the later lanes of the
word take the record's ``confirmed``, and the lanes before N keep the old value. A bit
marked while the copy is 0 leaves erased, whether it is kept or becomes part of a fill.

The first packet after a reset is unframed and unconfirmed, and so is every packet after a
loss of frame lock, so every unframed bit leaves erased. Most of them arrive erased
already, but the tracking words in which the framer is still searching (for example while
a match waits out its neighbours) arrive clean and are erased only by this rule.

Quality verdicts
~~~~~~~~~~~~~~~~

``sw_lqc`` judges the input stream in windows and sends one verdict per window on
``verdict_i`` (``valid``, ``last``, ``erase``). A verdict covers the bits after the
previous verdict's ``last`` up to and including its own ``last``, and the first verdict
after a reset covers every bit up to its ``last``. When ``erase`` is 1 every bit it covers
leaves erased.

Verdicts enter a queue of 16 in every clock in which ``verdict_i.valid`` is high and
``soft_rst_i`` and ``switch_now`` are low. ``rst_ni``, ``soft_rst_i`` and ``switch_now``
empty the queue. At the back, lane j of a word (bit i = index + j) is compared only with
the oldest verdict H in the queue:

- H covers bit i when ``sd(H.last, i) >= 0``.
- A bit is uncovered when the queue is empty or when ``sd(H.last, i) < 0``.
- H leaves the queue after the word when ``sd(H.last, index + 3) <= 0``, that is, when its
  last bit lies in this word or before it.

A covered bit leaves erased when ``H.erase`` is 1. An uncovered bit always leaves erased,
so a missing or late verdict can never let a bit through unflagged. Dropped bits are
compared too and leave nothing.

These rules are exact for any ``last``. For every bit to be covered, the producer must
keep to three rules, which ``VerdictNoOverflow_A`` and ``VerdictCovered_A`` in
``sw_framer_verdict`` check:

- ``last`` increases from verdict to verdict, and at most one verdict ends in any word.
  Windows of whole words end on lane 3, which meets this.
- The verdict that covers a bit of input word k is presented no later than the clock in
  which the framer accepts input word k + 64.
- No more than 16 verdicts are waiting. Windows of at least 8 words give at most 11.

``sw_lqc`` runs at the framer input with windows of at most 32 words, so its verdicts
arrive at least 32 words before the bits they cover reach the back.

Mode switching
--------------

Working copies
~~~~~~~~~~~~~~

The framer keeps two working copies, both in ``sw_cfg_shadow``. The sync copy
(``pattern``, ``mask``, ``sync_len``, ``tolerance`` and the four ``acq_run`` fields) is
used by the correlators and the run detector. The frame copy (``window``, ``miss_limit``,
``frame_len``) is used by the framing rules. Both load from the active entry on
``load_active`` and from the pending entry on ``switch_now``, and each loads from the
pending entry when the tagged word of a frame-boundary switch passes its own stage, and
only then. ``load_active`` wins over the other loads. It comes one clock after a reset
ends, when no word is in flight, and the new copies apply to every word accepted from
then on.

Switch at bit B
~~~~~~~~~~~~~~~

The tag marks bit B, at lane ``tag.lane`` of the tagged word. In the tagged word the
correlators and the run detector of lanes below ``tag.lane`` use the old sync fields, and
lanes ``tag.lane`` to 3 use the pending entry (bit n uses the fields that hold for bit n).
The framing rules use the pending frame fields for the whole tagged word and every later
one. The packer has no mode fields, because every frame length is already fixed in its
records, so it switches at B without any action. ``switch_done_o`` pulses once the tagged
word has been marked at the back of the delay line.

Request
~~~~~~~

The request runs in five states and returns to IDLE on ``rst_ni``, ``soft_rst_i`` and
``switch_now``. ``SWITCH_LEAD_BITS`` is 128 (``sw_pkg``).

=============  ===========================================  ===========================================
State          Action                                       Next
=============  ===========================================  ===========================================
IDLE           none                                         PREDICT with ``B = E`` when
                                                            ``frame_switch_armed`` is high and the
                                                            framer is framed
PREDICT        one step per clock: if                       IDLE when ``frame_switch_armed`` is low or
               ``(B - nco_index_i) mod 2^16`` is at least   the framer is searching, otherwise REQUEST
               ``SWITCH_LEAD_BITS`` and below 2^15, B is    once B is final
               final, otherwise B grows by ``frame_len``
REQUEST        ``switch_req_o`` holds ``valid``, B and      IDLE when ``frame_switch_armed`` is low,
               ``pending_mode``                             otherwise WAIT_TAG in the clock
                                                            ``switch_ack_i`` is high
WAIT_TAG       none                                         WAIT_DISARM when ``switch_done_o`` pulses
WAIT_DISARM    none                                         IDLE when ``frame_switch_armed`` is low
=============  ===========================================  ===========================================

While the framer is searching an armed switch waits in IDLE. WAIT_DISARM keeps the
still-armed flag of the clock after ``switch_done`` from starting a second request. A late
arm is safe. Armed while the front is at bit 560 of a 588-bit CD frame, for example, E is
only about 28 bits ahead, which is behind the NCO, so PREDICT adds one or more frame
lengths and the switch happens at a later frame start, never within a frame.

Resets and command switch
-------------------------

``rst_ni``, ``soft_rst_i`` and ``switch_now`` clear the whole datapath of the unit: the
transition history (``b_prev`` = 0, ``e_prev`` = 1), the correlator history, the run
counts (63), the framing state (searching, no guard, no previous event, no ``last_match``
and no pending match), the pipeline, the delay line, the records, the verdict queue, both
copies of ``confirmed``, the bit queue and the packer. Words in flight are lost. A word or
verdict presented in the clock of ``switch_now`` or while ``soft_rst_i`` is high is
ignored.

``soft_rst_i`` and ``switch_now`` set the discontinuity flag, which goes on the next word
emitted, and ``rst_ni`` clears it. The working copies are not touched by ``soft_rst_i``.
They reset to zero on ``rst_ni`` and load from the active entry on ``load_active``.

Latency
-------

A latency of n words plus c clocks means that the output for input word k is valid c
clocks after the clock in which input word k + n arrived.

===========================================================================  =============================  ======
Path                                                                         Words                          Clocks
===========================================================================  =============================  ======
deciding word to ``sync_o`` and the framing pulses                           0                              4
word holding the last bit of a sync to the word that resolves it             at most ``ceil((L - 1) / 4)``  0
``detect_i`` to ``out_word_o``                                               72                             8
``detect_i`` (tagged word) to ``switch_done_o``                              72                             6
===========================================================================  =============================  ======

The output latency holds for the input word that completes an output word, when the packer
is not still emitting earlier words. Fill and packet ends can make the packer emit several
words in a row, at one per clock, and the words after them then leave up to 9 clocks
later. The delay line is word-gated, so the last 72 words of a stream stay in the unit
until more words arrive.

Implementation
--------------

The front is a pipeline of three clocked stages (transitions, correlator difference,
popcount and compare) followed by the framing state in ``sw_framer_ctrl``. A register
splits the popcount of each lane from the masked XOR to meet 80 MHz. The neighbour rule
adds one 16-bit compare per lane and the pending register to the framing clock, and the
run detector adds two 6-bit run counts chained over the four lanes ahead of the
correlator difference register. The held sync at d = 0 adds a register of 8 bits and,
for every lane, compares with ``last_match`` and the other three lanes, which run in
parallel with the window compares and are selected by the lowest candidate. The framing
word then enters ``sw_word_delay`` with 72 slots and two output clocks. The mark stage
and the packer queue add one clock each, and the output word is registered.

``sw_framer_mark`` holds up to four records, more than the ``frame_len`` rule lets the
front produce within 72 words, and an assertion checks that it never overflows. A record
is always made before the first bit it marks reaches the back (see `Frame errors`_).

``sw_framer_packer`` holds a 64-bit queue of marked bits and a word under construction.
Each clock it takes up to the next 32 bits, stopping after a last bit, or adds up to 32
fill bits, and emits at most one word. During a fill of 255 bits it emits 9 words in a
row while up to 36 new bits wait in the queue.

``sw_framer_verdict`` holds the verdict queue and compares the four lanes of the delayed
word with the oldest entry, one 16-entry select and four 16-bit subtractions in front of
the mark register. The mark stage keeps the back copy of ``confirmed`` and ORs both
erasures into the word it registers, and the packer carries ``error`` beside ``slip`` in
its close FIFO.

The synthesis figures of the unit are on :doc:`../implementation` (Results). The word
valid of the correlator stage is the shift enable of every slot of the 72-word delay
line, a net of about 1,900 loads that placement has to buffer. A circular buffer, with
the valid driving only a write pointer, would remove that net.

Verification
------------

Expected values come from ``dv/units/framer/gen_vectors.py``, a separate implementation
of the rules on this page that steps the framer one word at a time and the packer one
bit at a time. The script also replays every stimulus, verdicts included, through the
project model (``sw_model.framer``) and stops when the two differ in any output word, sync
event, framing pulse, rise of ``frame_confirmed_o``, switch request or ``switch_done_o``
count. The script writes, per test, the clock-by-clock stimulus, the two mode entries
with the expected switch boundary, the expected output words and the expected events. The
stimulus gives every word a kind, as the timing loop sends it, or none. The
testbench ``tb_sw_framer`` drives one stimulus line per clock, raises
``frame_switch_armed`` as the registers do and acknowledges a switch request at once.
It compares every output word, every ``sync_o`` event and framing pulse in order, each
rise of ``frame_confirmed_o``, the boundary of the switch request and the number of
``switch_done_o`` pulses. Every test also gets quality verdicts from the script, one per
window of 8, 16 or 32 words (drawn from the seed) on the clock after the window's last
word, with ``erase`` = 0 unless the test says otherwise. No test leaves a bit uncovered,
because ``VerdictCovered_A`` would stop it, so the erasure of uncovered bits is covered
by the proof ``framer_verdict`` alone. Resets and command switches under traffic are
placed where no output word is due within two clocks, so the words lost to them are
exactly those still inside the unit.

``make test-<name>`` runs each test with seed 1 (``FRAMER_SEED`` selects another), and
every test below passes. Seeds 2 and 3 of ``framer_random``, ``framer_acq``,
``framer_reset``, ``framer_neighbour``, ``framer_runs``, ``framer_hold``,
``framer_falsematch``, ``framer_confirm``, ``framer_verdict``, ``framer_misalign``,
``framer_ambiguous`` and ``framer_acqframe`` pass as well.

=====================  ========================================================================
Test                   Covers
=====================  ========================================================================
``framer_tol``         syncs with 0 and 2 errors (tolerance 2) found, 3 errors missed and
                       inserted
``framer_polarity``    inverted levels, errors at and beyond the tolerance, soft reset between
                       polarities
``framer_flywheel``    single and double misses inserted, three misses losing frame lock,
                       reframing behind the guard
``framer_slip``        slips of +1, -1, +8 and -8 with a window of 8 and ``frame_error`` on
                       each slipped frame, syncs at +9 and -9 ignored
``framer_acq``         acquisition events with distances, framing at TRACK, loss when the lock
                       leaves TRACK mid-frame and reframing
``framer_defect``      erasures starting inside a sync, and a dropout that wipes part of a sync
``framer_bigslip``     window 200, fill of 200 bits and drop of 200 bits, no bubbles
``framer_switch``      frame-boundary switch to a 1488-bit frame and another sync pattern at B
``framer_latearm``     arming at bit 560 of a 588-bit frame switches at the next predicted
                       frame start
``framer_highindex``   a switch armed in the frame that holds index 2^15, so that B lies above
                       it and the NCO index below
``framer_rearm``       a second arm after the first switch is done, with the second boundary
                       exactly ``SWITCH_LEAD_BITS`` ahead of the NCO at the first PREDICT step
``framer_reset``       soft reset, ``rst_ni`` and ``switch_now`` under traffic, words without a
                       kind in the first two clocks after each reset
``framer_flush``       a soft reset in the clock in which a boundary record reaches the mark
                       stage, and a command switch in the clock in which a verdict is
                       presented, so the record and the verdict are both dropped
``framer_random``      40 frames with random slips, errors, misses, lock drops, defects and 8 %
                       bubbles
``framer_short``       160-bit frames (the shortest the ``frame_len`` rule allows with a window
                       of 16), random slips and misses, so records and packet ends come close
                       together
``framer_neighbour``   the CD sync (tolerance 0) with 11T runs before and after it, so pairs of
                       exact matches 11 bits apart, in acquisition and in TRACK: no event and
                       no framing from a pair, framing on the next clean sync, window
                       acceptance beside a neighbour
``framer_runs``        a DVD-like entry with the run detector on: 14T and 4T runs stretched by
                       -1 to +2 bits in acquisition and in HOLD while searching, pairs off by 2
                       dropped, then framing by the correlators in TRACK
``framer_hold``        HOLD over two sync positions (inserted, miss count kept), a HOLD ending
                       inside a window, a slip after HOLD, and HOLD_EXPIRED dropping frame
                       lock, then reframing
``framer_falsematch``  a sync pattern in the data 300 bits before the real frame starts: the
                       false framing misses three syncs, every bit of it leaves erased and each
                       of its frames has ``frame_error``, then the real framing is confirmed at
                       its second sync
``framer_confirm``     a slip and a miss before the first sync at d = 0 (both frames erased and
                       flagged), a slip while confirmed (flagged, not erased), three misses
                       losing frame lock, reframing and confirming again, and HOLD over a sync
                       (inserted and flagged)
``framer_misalign``    a one-bit slip just before a defect over the closing sync, a frame 8 bits
                       long then one 8 bits short, and a frame 8 bits long with a defect over
                       the next expected sync (window 4): every frame that is not one
                       transmitted frame is flagged, which the script checks against the data
                       it sent
``framer_ambiguous``   the CD sync (tolerance 0, window 4) with frames 11 and 7 bits short
                       before an 11T run, a frame 11 bits long after one, and in-place syncs
                       with 11T runs on either side: every ambiguous sync and the frame after
                       it flagged, checked against the data sent as above
``framer_verdict``     windows of 8, 9, 12, 16 and 32 words, eight of them failing, over
                       unframed, unconfirmed and confirmed bits and a slip with fill
``framer_window255``   window 255 with a 32-bit sync and 700-bit frames: slips of +255 and -255
                       and a miss, each flagged on the frame's last word, no bubbles
``framer_holdmiss``    a sync at d = 0 held in a tracking word and resolved in the holding word
                       of an 85-bit dropout, once after one missed sync and once after two,
                       with a miss limit of 3: each accepted sync clears the miss count, so
                       the miss after it keeps the frame
``framer_holdwindow``  a missed sync whose window ends in the first holding word after
                       tracking words, and dropouts ending 23 and 18 bits into a sync whose
                       hold runs on over a 64-bit post-guard: the missed sync and the one cut
                       by 23 bits are inserted in holding words with the miss count kept, and
                       the frames after them close clean at the next syncs found at d = 0. The
                       sync cut by 18 bits still matches within the tolerance of 2, so it is
                       held and accepted in holding words and both frames beside it close clean
``framer_acqframe``    a sync that ends in acquisition words and resolves in the first tracking
                       word starts framing, and the next sync confirms it. A sync 2 bits
                       early that ends in one acquisition word while framed loses frame lock
                       and does not frame, and framing starts at the next sync. No frame
                       that is not one transmitted frame leaves unflagged, checked against the
                       data sent as in ``framer_misalign``
``framer_holdsync``    holding words that start 20 bits into a clean sync ahead of an 85-bit
                       dropout: after a missed sync the sync at d = 0 is held and accepted
                       there, so the frame it opens closes clean, and a sync one bit late in
                       such words is inserted, not slipped, with both frames beside it flagged
=====================  ========================================================================

The proofs are in ``dv/formal``. Each property is also a concurrent assertion in the RTL,
which every unit test runs, except the covering-verdict check of ``framer_verdict`` and
the order check of ``flop_fifo``, which need the proof's own record of the verdicts or of
the tracked word. In the RTL, ``VerdictCovered_A``
asserts the stronger condition that no bit reaches the back uncovered. Where the table
names a fault, the proof fails with that fault in the RTL.

The packer proof runs the packer at 8-bit words and a 24-bit queue (parameters
``WORD_BITS`` and ``QUEUE_BITS``), feeds it one marked bit among unmarked ones, and is
bounded at 9 clocks, in which up to 24 input bits reach the output. k-induction at depth
12 does not close it, because the induction step fails on the single-bit order properties
from a state that the inputs cannot reach (two marked bits in the queue).

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Assertion in the RTL
   * - ``packer``
     - every kept bit leaves once, in order, at the position its ordinal gives, with
       its own erasure flag, fill bits leave erased, fill and unused positions follow
       the real bits, and ``frame_error`` is set only on a last word (bounded at 9 clocks)
     - ``BitsConserved_A``, ``FillErased_A`` and ``FrameErrorOnLast_A`` in
       ``sw_framer_packer``
   * - ``framer_shadow``
     - the working copies change only on ``load_active``, ``switch_now`` or the tagged
       word at their own stage, and then take the right entry (unbounded, k-induction at
       depth 4)
     - ``SyncCopyOnlyOnLoad_A``, ``FrameCopyOnlyOnLoad_A``, ``TagTakesPending_A`` in
       ``sw_framer_copies``
   * - ``framer_neighbour``
     - on ``sw_framer_ctrl`` with correlator words of consecutive indices, a sync length
       of 4 to 8 and the run detector off: a frame never starts at a match that has
       another match within the sync length on either side (bounded at 12 clocks, about
       1 minute with bitwuzla). Fault: the neighbour test removed.
     - ``FrameStartResolved_A`` in ``sw_framer_ctrl`` (a framing start comes only from a
       resolved pending match of kind *frame* that is not near)
   * - ``framer_confirm``
     - on ``sw_framer_ctrl`` with the same correlator words, a window of at most 4 and
       frames of 24 to 40 bits: a record that first hands out ``confirmed`` = 1 comes
       from a sync found at d = 0 while framed, ``frame_confirmed_o`` rises only with such
       a sync and falls only with frame lock or a flush, every record's ``error`` follows
       the record table, and no frame closes clean at a sync that has another match within
       the sync length on either side (bounded at 16 clocks). Faults: confirmation on a
       slip, no ``error`` on a miss in a tracking word or on a sync inserted in a holding
       word, or a held sync taken as clean with a neighbour in its own word.
     - ``ConfirmOnlyOnSync_A``, ``ConfirmedOnlyFramed_A``, ``AlignedOnlyConfirmed_A``,
       ``RecordConfirmFollowsState_A`` and ``ErrorByRecordTable_A`` in ``sw_framer_ctrl``
   * - ``framer_proven``
     - on ``sw_framer_ctrl`` with the correlator words of ``framer_confirm`` (sync length
       4 to 8, window at most 4), free word kinds and fixed frames of 24 to 40 bits: a frame closes without ``frame_error`` only as stated
       in `What a clean frame proves`_, judged by the harness from the records, the word
       kinds and a probe index, and a framing start opens an unconfirmed frame (bounded at
       20 clocks, about 18 minutes with bitwuzla). k-induction does not close it. Fault: a
       sync at d = 0 that closes a frame opened by a framing start taken as clean.
     - ``CleanCloseProven_A``, ``AlignedOnlyByCleanSync_A``, ``FlywheelByFrameLen_A``,
       ``AcqWordLosesFrame_A`` and ``FrameStartUnproven_A`` in ``sw_framer_ctrl``
   * - ``framer_proven_cover``
     - the same harness in cover mode: a clean close (step 15), and a framing start from a
       match made in acquisition words (step 3), within depth 20 in about 90 seconds
     - none, the second case is run by ``framer_acqframe``
   * - ``framer_kind``
     - on the whole ``sw_framer`` with free inputs: every accepted word reaches
       ``sw_framer_ctrl`` three clocks later with its own index and the class of the kind
       that came with it (TRACK a tracking word, HOLD a holding word, any other kind or none
       an acquisition word), unless a flush drops it on the way (unbounded, k-induction at
       depth 5, a few seconds). Fault: LOCK_HOLD classed as an acquisition word.
     - ``KindReachesFraming_A`` and ``KindOnlyWithWord_A`` in ``sw_framer`` (the class
       itself is checked by every unit test against the script)
   * - ``framer_misses``
     - on ``sw_framer_ctrl`` with the correlator words of ``framer_neighbour`` and free
       frame fields: after a holding word while framed the miss count is unchanged, or 0
       when that word accepted a held sync (unbounded, k-induction at depth 3, a few
       seconds). Fault: a held sync accepted in a holding word keeps the count.
     - ``HoldKeepsMisses_A`` in ``sw_framer_ctrl``
   * - ``framer_misses_cover``
     - the same harness in cover mode, with frames of 16 to 24 bits, a window of at most 2
       and a miss limit of 3: a held sync is accepted in a holding word after a missed sync
       (step 11), and a sync is inserted in a holding word right after a tracking word (step
       6), with the miss property asserted on the way (depth 24, about 30 seconds)
     - none, the reached cases are run by ``framer_holdmiss`` and ``framer_holdwindow``
   * - ``framer_mark``
     - on ``sw_framer_mark`` with free records, erasures and words of consecutive
       indices: a kept bit leaves unerased only when the record in force for it (the
       one applied in its word at or before its lane, otherwise the previous one, and
       none after a reset or flush) has ``confirmed`` = 1 (bounded at 20 clocks, under
       30 seconds). Fault: the new record's flag applied only after its first bit.
     - ``UnconfirmedErased_A`` in ``sw_framer_mark``
   * - ``framer_verdict``
     - on ``sw_framer_verdict`` with a queue of 4, words of consecutive indices and
       verdicts in bit order within 1024 bits of the back: a bit leaves without the
       verdict erasure only when the verdict that covers it by the rule above has been
       queued and has ``erase`` = 0 (bounded at 12 clocks, about 1 minute with
       bitwuzla). Fault: covering one bit past ``last``. Depth 16 takes 17 minutes, and
       an unbounded run with ``abc pdr`` does not finish in 15 minutes.
     - ``VerdictNoOverflow_A`` and ``VerdictCovered_A`` in ``sw_framer_verdict``
   * - ``flop_fifo``
     - on ``sw_flop_fifo`` at depth 4 with 8-bit words, free flushes, pushes into a full
       FIFO only with a pop and pops only when it holds a word: the fill follows the
       pushes and pops and never exceeds the depth, and any one pushed word reaches the
       head unchanged after exactly the words queued ahead of it have left, so no word is
       lost, doubled or reordered (unbounded, k-induction at depth 8, a few seconds).
       Reading the head one slot past the read pointer makes the proof fail.
     - ``FillBound_A`` and ``NoUnderflow_A`` in ``sw_flop_fifo``. The order property is
       checked by the proof alone, because it needs the proof's tracked word.

