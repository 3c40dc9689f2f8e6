Capture and ring
================

Capture states
--------------

survey_probe's states and commands (:doc:`../trace`), on the E stage:

::

            reset, AUTO_ARM=0          reset, AUTO_ARM=1
                 │                          │
                 ▼          ARM             ▼        first trigger
              ┌──────┐ ───────────────► ┌──────┐ ───────────────► ┌──────┐
              │ IDLE │                  │ PRE  │                  │ POST │
              └──────┘                  └──────┘ ◄── ARM ──────── └──────┘
                                          │  ▲                      │ post count done,
                                   DISARM │  │ ARM                  │ room stop, DISARM
                                          ▼  │                      ▼
                                        ┌──────┐ ◄── drain ─────────┘
                                        │ DONE │
                                        └──────┘

* ARM (the common REARM command) in any state clears the stream (position 0, the packer
  empty, bundles in flight dropped), the ring (no valid word, write position 0, sync table
  empty, no trigger placed), the counters REG_RECORDS_IN, REG_CYCLES_IN, REG_WORDS_WRITTEN
  and REG_POST_LEFT, and enters PRE at the end of its S1 cycle. The E cycle of the command
  itself is not captured; the first E cycle after it is, as a sync token.
* DISARM (REG_DISARM) in PRE or POST stops the capture: its S1 cycle is not captured and
  carries the stop bundle. A DISARM acting in the cycle of a post-count or room stop is that
  stop (cause 3, no ROOM_STOP); one while the capture drains changes nothing. In IDLE or
  DONE it does nothing. ARM wins over DISARM in one cycle (only a unit bench can drive
  both).
* The stop (DISARM, the post count done, or the room stop) ends coding; the state stays
  PRE or POST while the pipeline drains (the stop bundle through O, S and P, the packer's
  last words into the ring, at most 6 cycles) and becomes DONE at the end of the cycle that
  loads its last word into the RAM input flops, or of the stop bundle's W cycle (e + 4 for a
  stop in E cycle e) when no word is left to write. Entering DONE raises the interrupt cause
  HIST_FROZEN.
* With ``AUTO_ARM = 1`` the block leaves reset in PRE as after an ARM, with one difference:
  the first captured cycle after reset is the first one whose record entered the input flops
  after reset (the record on ``rec_i`` in the cycle that ends with the first clock edge with
  ``rst_ni`` high). The three E cycles before it (E cycles 0, 1 and 2 after reset: stages I,
  C and L hold no record taken after the reset yet) are not captured; that first captured
  cycle is the sync, with the time of its own ``rec_i`` cycle. An ARM acts in E cycle 2 at
  the earliest (the register port grants from cycle 1), so the first E cycle after an ARM is
  always captured as stated above. A DISARM acting in one of the three stops the capture as
  in any PRE cycle: the capture is empty and holds no sync point.
* Readout (the trace window) only in IDLE and DONE; a trace read in PRE or POST (draining
  included) returns ``err``.

A cycle is **captured** (coded) when its record is in E while the state is PRE or POST, no
ARM or DISARM acts in that cycle, the capture has not stopped, and, in POST, the post count
and room rules below let it through.

Triggers
--------

A captured cycle is a **trigger cycle** when its ``trig_i`` was high and the active
``trig_in_en`` is set (``trig_i`` travels with its record), or when a SW_TRIGGER command's
S1 cycle was the cycle before. Every trigger cycle is marked in the stream (a marker, or the
sync token's T bit). The first trigger cycle in PRE **places** the trigger: the state
becomes POST, the post count ``post_left`` takes the active ``post_count``, and the ring
keeps the stream position of the cycle token (marker or sync) for REG_HIST_TRIG. Trigger
cycles in POST are marked only.

Post count and room stop
------------------------

In POST, cycle ``t`` after the trigger cycle is captured only when

* ``post_left`` is not 0 (it then counts down by one), and
* ``room``: ``LIMIT - P_(t-1) >= ROOM_MARGIN`` (modulo ``2^PW``), where ``P_(t-1)`` is the
  stream position of the previous cycle's bundle, ``LIMIT = (floor(P_A / WORD_W) +
  RING_WORDS) * WORD_W`` with ``A`` the last sync cycle at or before the trigger cycle,
  ``ROOM_MARGIN = 2 * BUNDLE_MAX + RUN_LONG`` (386 at the default) and ``PW =
  clog2(RING_WORDS * WORD_W) + 2`` (19).

The first cycle that fails either is the stop. So the capture keeps the trigger cycle and
``post_count`` cycles after it (``post_count`` = 0: the trigger cycle is the last), unless
the stream would reach the word of the sync token before the trigger: the room stop ends
the capture first, keeps that sync and the trigger decodable, and raises the status event
ROOM_STOP. (The bits after ``P_(t-1)`` are at most two bundles and the stop's run close, so
the last word written is below ``floor(P_A / WORD_W) + RING_WORDS``.) REG_STATUS says which
stop happened.

Ring
----

``RING_WORDS`` words of ``WORD_W`` bits on ``cmn_hist_ram`` (four ``fakeram_256x128`` at the
default). Stream word ``j`` is written at position ``j mod RING_WORDS``, one word at most per
cycle, from the RAM input flops loaded in the W stage.

* ``words``: stream words written since ARM (REG_WORDS_WRITTEN, 32-bit, saturating).
* valid words ``n = min(words, RING_WORDS)`` (REG_HIST_VALID); the oldest valid word is at
  position 0 while ``words < RING_WORDS``, else at the write position (REG_HIST_WPTR).
* Ring word index ``r`` (0 = oldest valid) is at position ``(oldest + r) mod RING_WORDS``:
  the trace window reads by index.
* ``tail``: bits of the newest word in the stream (1 to ``WORD_W``; 0 with no word),
  REG_TAIL_BITS; the stream ends at ``(n - 1) * WORD_W + tail``.

Sync table and the oldest sync point
------------------------------------

The ring keeps the stream positions of the sync tokens whose first word is still held, in a
table of 32 entries (``TC_SYNC_SLOTS``), oldest first. A sync cycle pushes its sync token's
position (stream word modulo ``4 * RING_WORDS``, bit in the word). When the ring writes
stream word ``j >= RING_WORDS`` it overwrites word ``j - RING_WORDS``; if the oldest entry
starts in that word, the entry is dropped. Sync tokens start at least ``SYNC_MIN >=
RING_WORDS / 16`` words apart, so at most 17 are held plus one in flight, and the table
never fills.

The **oldest sync point** (REG_SYNC_OLDEST) is the oldest entry, given as the ring word
index (0 = oldest valid word) of its first bit and the bit in that word. A sync token is
complete in the ring once its first word is: its other words are newer. After a wrap,
software decodes from the oldest sync point; the words before it (fewer than ``SYNC_WORDS``
plus one bundle) cannot be decoded.

The **trigger marker's word** (REG_HIST_TRIG) is the ring word index and bit of the placed
trigger's marker (or of its sync token), valid once the trigger is placed. The room stop
keeps it in the ring.

Single RAM port
---------------

Words are written only in PRE and POST (until the drain ends) and read only in IDLE and DONE.
A read accepted in S1 in DONE loads the RAM input flops at the end of S1; an ARM in the next
S1 cycle clears the pipeline, and the first word after it reaches the RAM input flops at the
end of its W stage (the end of cycle A+5 for an ARM in S1 cycle A); the last word of a capture is in the RAM input
flops at the end of the cycle that enters DONE, so the first read after it is in the next
cycle's flops: a read and a write never share the port, and an
ARM never drops a read in flight. The read data is valid two cycles after the S1 cycle
(the front end's S3).

Status counters
---------------

========================= =====================================================================
counter                   value (cleared by ARM)
========================= =====================================================================
REG_RECORDS_IN            captured cycles with a valid record (32-bit, saturating)
REG_CYCLES_IN             captured cycles (32-bit, saturating)
REG_WORDS_WRITTEN         stream words written (32-bit, saturating)
REG_POST_LEFT             ``post_left``, cycles still to capture in POST (24-bit: set to
                          ``post_count`` when the trigger is placed, then counting down)
========================= =====================================================================

Compression is ``REG_RECORDS_IN`` divided by the words those records took; the benches
measure it in records per word from the stream's words and records (:doc:`verification`).
