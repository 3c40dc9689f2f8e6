Record coding and token format
==============================

Field table
-----------

The record is cut into ``NUM_FIELDS`` fields, field 0 at bit 0 and each next field above
the previous one, with no gap: field ``f`` is bits ``[off_f + W_f - 1 : off_f]``,
``off_f = W_0 + ... + W_(f-1)``, and the widths sum to ``RECORD_W``. Each entry of
``FIELDS`` (type ``tc_field_t``, entry ``f`` at ``FIELDS[f]``, entries at and above
``NUM_FIELDS`` ignored) says:

========== ======== =================================================================
member     bits     meaning
========== ======== =================================================================
``width``  [12:6]   ``W_f``, 1 to 64
``delta``  [5]      0: repeat-coded (a changed field is a literal); 1: delta-coded
``dwidth`` [4:0]    ``D_f``, the short-delta width, 1 to ``W_f - 1`` (delta fields only;
                    0 for repeat fields); a delta-coded field is at most 32 bits wide
========== ======== =================================================================

Default table (``TC_DEF_FIELDS``, ``NUM_FIELDS`` = 8) on the default record ``tc_rec_t``,
survey_probe's capture record without its timestamp (the same bit positions, 100 bits):

=== ============= ======== ==== ======== ==== =================================================
f   field         bits     W_f  coding   D_f  why
=== ============= ======== ==== ======== ==== =================================================
0   ``ctrl``      [3:0]    4    repeat        ``req``, ``we``, ``gnt``, ``rvalid``: change
                                              together at every handshake edge
1   ``addr``      [19:4]   16   delta    6    addresses step (+1, small strides)
2   ``wdata``     [51:20]  32   delta    8    sample data moves by small steps, else literal
3   ``id``        [54:52]  3    repeat        3 bits: a delta would be no shorter
4   ``rdata``     [86:55]  32   delta    8    as ``wdata``
5   ``rsp_id``    [89:87]  3    repeat
6   ``event``     [96:90]  7    repeat        fault vector [95:90] and trigger mark [96]:
                                              rare
7   ``stage_win`` [99:97]  3    repeat        sequencer stage [98:97], ``win`` [99]
=== ============= ======== ==== ======== ==== =================================================

Reference record
----------------

Each record is coded against the **reference**: the last valid record before it on
``rec_i`` (captured or not). The reference resets to all zeros and takes every valid
record in stage C; an invalid cycle leaves it unchanged. Field ``f`` of a valid record has
**changed** when it differs from the reference's field ``f``. The record is **same** when it
is valid and no field has changed.

For a delta-coded field, ``delta = (cur_f - ref_f) mod 2^W_f`` read as a signed ``W_f``-bit
number; it is **short** when ``-2^(D_f-1) <= delta <= 2^(D_f-1) - 1``.

The stream
----------

The capture since ARM is one bit stream. Stream bit ``k`` is bit ``k mod WORD_W`` of stream
word ``k / WORD_W``; stream word ``j`` is written at ring position ``j mod RING_WORDS``.
Register word ``i`` of a ring word (the trace window, :doc:`registers`) is its bits
``[32 i + 31 : 32 i]``.

A token is a bit string ``T[L-1:0]`` of length ``L``; it goes into the stream low bit
first: ``T[0]`` at the stream's next position, then ``T[1]``, and so on. A token straddles
words freely: its bits simply continue at bit 0 of the next word. Inside a token, each
field below is stored low bit first at the positions given. The prefix code is read from
``T[0]`` up:

============== ================= ============== ==============================================
token          prefix (T[0], ..) length         codes
============== ================= ============== ==============================================
record         0                 up to          one valid record that differs from the
                                 ``REC_MAX``    reference
run            1, 0              7 or 16        1 to 4,096 cycles, each the same record again
                                                (repeat run) or with no record (empty run)
sync           1, 1, 0           ``SYNC_LEN``   one cycle, its full record and 64-bit time
trigger marker 1, 1, 1, 0        4              the next cycle coded is a trigger cycle
reserved       1, 1, 1, 1                       never written; a decoder stops with an error
============== ================= ============== ==============================================

Record token
~~~~~~~~~~~~

========================= ===============================================================
bits                      content
========================= ===============================================================
``T[0]``                  0
``T[NUM_FIELDS:1]``       changed-field bitmap: ``T[1+f]`` = field ``f`` changed
then, for every changed   a delta-coded field: one flag bit, then 0 with ``D_f`` bits of
field in order ``f`` =    the short delta (two's complement), or 1 with ``W_f`` bits of
0, 1, ..                  the literal value; a repeat-coded field: ``W_f`` bits of the
                          literal value
========================= ===============================================================

Length ``1 + NUM_FIELDS + sum over changed fields of len_f``, with ``len_f`` = ``1 + D_f``
(short delta), ``1 + W_f`` (delta field, literal) or ``W_f`` (repeat field). The bitmap is
never all zeros (a same record is coded by a run), so an all-zero bitmap is never written;
the zeros after the end of the stream read as such, which a decoder may take as the end.

Run token
~~~~~~~~~

========================= ===============================================================
bits                      content
========================= ===============================================================
``T[1:0]``                ``2'b01`` (``T[0]`` = 1, ``T[1]`` = 0)
``T[2]``                  kind ``K``: 0 repeat run (valid records equal to the reference),
                          1 empty run (cycles with ``rec_valid_i`` low)
``T[3]``                  size ``S``: 0 short, 1 long
``T[6:4]`` (S = 0)        ``n - 1``, n = 1 to 8 cycles; length 7
``T[15:4]`` (S = 1)       ``n - 1``, n = 9 to 4,096 cycles; length 16
========================= ===============================================================

The encoder uses the short form for runs of up to 8 cycles and the long form otherwise.

Sync token
~~~~~~~~~~

============================================= ==================================================
bits                                          content
============================================= ==================================================
``T[2:0]``                                    ``3'b011``
``T[3]``                                      ``V``: the cycle has a valid record
``T[4]``                                      the cycle is a trigger cycle (a sync token never
                                              follows a marker; it carries the mark itself)
``T[68:5]``                                   the cycle's 64-bit time
``T[68 + RECORD_W : 69]``                     ``V`` = 1: the cycle's record; ``V`` = 0: the
                                              reference (so the decoder has it); field by
                                              field, each a ``W_f``-bit literal, in field order
============================================= ==================================================

``SYNC_LEN = 69 + RECORD_W`` (169 at the default). The sync token sets the decoder's time
and reference; decoding can start at any sync token.

Trigger marker
~~~~~~~~~~~~~~

``T[3:0] = 4'b0111``, length 4. The first cycle coded by the token after it (a record
token, or the first cycle of a run) is a trigger cycle.

The cycle's bundle
------------------

Each coded cycle (and the stop) makes one **bundle**: the tokens that cycle emits, in this
order, each possibly absent:

1. **run close**: the run token of the open run, when this cycle ends it: the cycle is not
   a run cycle of the open run's kind (a record token, a sync, a run of the other kind, a
   trigger cycle, or the stop), or the open run already has 4,096 cycles (run-length
   saturation: the full run is closed and this cycle starts a new one);
2. **trigger marker**: the cycle is a trigger cycle and not a sync cycle;
3. **cycle token**: a sync token in a sync cycle; else a record token for a valid record
   that is not same; else nothing: the cycle joins the open run of its kind (repeat for a
   same record, empty for an invalid cycle), or starts one. A trigger cycle always starts a
   new run (the marker sits before it).

The stop bundle holds only the run close of the open run, if any.

In hardware the bundle is ``3 + NUM_FIELDS`` segments, each a value and a length (0 when
absent): segment 0 the run close, 1 the marker, 2 the head (record token: ``T[0]`` and the
bitmap, ``1 + NUM_FIELDS`` bits; sync token: ``T[68:0]``), ``3 + f`` field ``f``'s code
(record token: ``len_f`` bits or 0; sync token: its ``W_f``-bit literal). The bundle is the
segments concatenated in that order, segment 0 lowest.

Sync placement
--------------

Let ``P_t`` be the stream position (bits since ARM) at which cycle ``t``'s bundle starts,
and ``s`` the last sync cycle before ``t``. Cycle ``t`` is a sync cycle when

* it is the first coded cycle after ARM (or after reset with ``AUTO_ARM``), or
* the last coded cycle ``u`` before ``t`` is not a sync cycle, and ``P_u - P_s >=
  SYNC_WORDS * WORD_W``, with ``SYNC_WORDS`` from the active configuration in cycle ``s``.

In a capture the coded cycles are consecutive (from ARM to the stop), so ``u = t - 1``: a
sync token starts at the first token boundary after every ``SYNC_WORDS`` words, one cycle
late (the compare is registered), and sync bundles start at least ``SYNC_WORDS`` words
apart. (The encoder keeps the decision from its last coded cycle through cycles it does not
code; only a unit bench drives such cycles.) The stream position of a sync token is ``P_t`` plus the length of its
cycle's run close.

Default figures
---------------

=============== ===== ==============================================================
quantity        bits  from
=============== ===== ==============================================================
``REC_MAX``     112   1 + 8 + (4 + 17 + 33 + 3 + 33 + 3 + 7 + 3)
``MARK_LEN``    4
``RUN_LONG``    16
``SYNC_LEN``    169   69 + 100
``CHARGE_MAX``  116   ``MARK_LEN + REC_MAX``: the most a non-sync cycle charges
``WORD_W``      128   ``CHARGE_MAX < 128``
``SLACK``       12    ``WORD_W - CHARGE_MAX``
``BUNDLE_MAX``  185   max(``RUN_LONG + MARK_LEN + REC_MAX`` = 132,
                      ``RUN_LONG + SYNC_LEN`` = 185)
``SYNC_EXCESS`` 41    max(``SYNC_LEN - WORD_W``, 0)
``EXCESS``      57    ``SYNC_EXCESS + RUN_LONG``
``STAGE_MAX``   184   ``WORD_W + EXCESS - 1``: bits the packer holds after any cycle
=============== ===== ==============================================================

Worst-case bound: one word per cycle
------------------------------------

**Charges.** Give every cycle ``c`` a charge: its own bundle without its run close, plus
the run token of the run that starts at ``c`` (if one does). A run cycle's own bundle has no
cycle token, so:

* a record cycle charges at most ``MARK_LEN + REC_MAX = CHARGE_MAX`` (116);
* a cycle that starts a run charges at most ``MARK_LEN + RUN_LONG`` (20);
* a cycle inside a run charges 0; the stop charges 0;
* a sync cycle charges at most ``SYNC_LEN`` (169): it has no marker.

Every run token is emitted once, in a later cycle than the one it is charged to; so over
any window of consecutive cycles, the bits emitted are at most the charges of the window
plus one run token (``RUN_LONG``): the run that was open when the window began.

**Syncs.** Between two sync cycles ``s < t`` the bundles of cycles ``s .. t-2`` hold at
least ``SYNC_WORDS * WORD_W`` bits (sync placement), each at most ``BUNDLE_MAX``, so there
are ``m = t - s - 1 >= ceil(SYNC_WORDS * WORD_W / BUNDLE_MAX)`` non-sync cycles between
them. Each charges at least ``SLACK`` below ``WORD_W``; a sync charges ``SYNC_EXCESS``
above it. With ``m * SLACK >= SYNC_EXCESS``, each sync's excess is paid back before the
next sync, so over any window the charges exceed ``WORD_W`` per cycle by at most one
``SYNC_EXCESS``; with the open run, the bits emitted exceed ``WORD_W`` per cycle by at most
``EXCESS = SYNC_EXCESS + RUN_LONG`` (57).

The smallest ``SYNC_WORDS`` that gives ``m * SLACK >= SYNC_EXCESS``: with ``M =
ceil(SYNC_EXCESS / SLACK)`` (4 at the default), ``SYNC_PROOF_MIN = floor((M - 1) *
BUNDLE_MAX / WORD_W) + 1`` (``floor(3 * 185 / 128) + 1 = 5``), and 1 when ``SYNC_EXCESS``
is 0. The range COMMIT accepts is ``SYNC_MIN = max(SYNC_PROOF_MIN, RING_WORDS / 16, 2)`` to
``SYNC_MAX = RING_WORDS / 2`` (64 to 512 at the default); the ``RING_WORDS / 16`` term
bounds the sync table (:doc:`ring`).

**Packer.** The packer holds ``O`` bits; in each cycle it adds the bundle ``b`` and writes
one word when ``O + b >= WORD_W``. After any cycle ``t``: if it wrote no word, ``O_t <
WORD_W``; if it did, take the last cycle ``s`` before ``t`` without a write (or the start,
``O = 0``), then ``O_t = O_s + sum(b, s+1 .. t) - WORD_W * (t - s) < WORD_W + EXCESS``.
So ``O`` never exceeds ``STAGE_MAX = WORD_W + EXCESS - 1`` (184), one word per cycle is
always enough, and the staging register of ``STAGE_MAX`` bits never overflows. The
packer's window is ``STAGE_MAX + BUNDLE_MAX`` bits (369). At the stop the packer writes
what it holds, one word per cycle (at most two words, the last padded with zeros).

**Worst stream.** Every field changing every cycle to a value whose delta is not short
makes 112-bit record tokens every cycle, one sync of 169 bits at the first boundary after
every ``SYNC_WORDS`` words: the packer writes one word in 112 of every 128 cycles plus the
syncs, and ``O`` stays within the bound. A trigger every cycle adds 4 bits to each.

Elaboration computes these figures from the table (``tcomp_pkg``) and stops when
``CHARGE_MAX`` is not below 256, or ``SYNC_MIN > SYNC_MAX``.

Decoding
--------

Software decodes a stopped ring (state DONE, :doc:`ring`):

1. Read REG_HIST_VALID (``n`` words), REG_SYNC_OLDEST (index ``i``, bit ``b``, valid),
   REG_TAIL_BITS (``tail``) and the field table (REG_FIELDk). Stop if no sync is held.
2. Read the ``n`` ring words from index 0 (the oldest) over the trace window, word 0 first,
   and join them into one bit array, word index ``r`` bit ``k`` at ``r * WORD_W + k``.
   The stream ends at ``end = (n - 1) * WORD_W + tail``.
3. Decode from ``pos = i * WORD_W + b``:

::

   ref = None; time = None; trig_next = False; cycles = []
   while pos < end:
       if bit(pos) == 0:                                    # record token
           bitmap = bits(pos + 1, NF); pos += 1 + NF
           rec = copy(ref)
           for f in 0 .. NF-1:
               if bitmap[f]:
                   if DELTA[f]:
                       flag = bit(pos); pos += 1
                       if flag == 0:
                           d = signed(bits(pos, D[f])); pos += D[f]
                           rec[f] = (ref[f] + d) mod 2**W[f]
                       else:
                           rec[f] = bits(pos, W[f]); pos += W[f]
                   else:
                       rec[f] = bits(pos, W[f]); pos += W[f]
           time += 1; cycles.append((time, True, rec, trig_next))
           ref = rec; trig_next = False
       elif bit(pos + 1) == 0:                              # run: 1, 0
           kind = bit(pos + 2); size = bit(pos + 3)
           width = 12 if size else 3
           n_run = bits(pos + 4, width) + 1; pos += 4 + width
           for k in 0 .. n_run-1:
               time += 1
               cycles.append((time, kind == 0, ref if kind == 0 else None,
                              trig_next and k == 0))
           trig_next = False
       elif bit(pos + 2) == 0:                              # sync: 1, 1, 0
           valid = bit(pos + 3); trig = bit(pos + 4)
           time = bits(pos + 5, 64); ref = bits(pos + 69, RECORD_W)
           pos += 69 + RECORD_W
           cycles.append((time, valid == 1, ref if valid else None, trig == 1))
           trig_next = False
       elif bit(pos + 3) == 0:                              # marker: 1, 1, 1, 0
           trig_next = True; pos += 4
       else:
           error("reserved token")

``bits(p, w)`` is the ``w``-bit number whose bit ``k`` is stream bit ``p + k``; ``rec[f]``
is field ``f`` (bits ``off_f`` up). ``cycles`` lists every captured cycle from the sync on
with its time, whether it carried a record, the record, and whether it was a trigger cycle:
the records given back are the records on ``rec_i``, bit for bit, and the times those of the
cycles they were on ``rec_i``. A decoder that starts elsewhere than at a sync token has no
reference and must not decode.
