The chain: segments, tokens and passes
======================================

Segment (``snap_seg``)
----------------------

One per group of watched registers, placed by the integrator next to them.

::

                 data_i[SEG_W]
                      │
                      ▼
                 ┌─────────┐ data_q (tap flops, every cycle)
                 └────┬────┘
                      │ capture (cap_now && sel_q): {0, data_q, header}
                      ▼
   chain_i ──┬──► ┌──────────────────────────────┐ R[L-1:0], shifts lanes bits
   [CHAIN_W] │    │ capture-and-shift register R │ toward bit 0 (DUMP, selected)
             │    └──────────────┬───────────────┘
             │                   │ R[CHAIN_W-1:0]
             │    sel_q ◄────────┼──── chain_i[0] (SELECT)
             │      │            │
             ▼      ▼            ▼
          ┌──────────────────────────┐
          │ mux: DUMP and sel_q: R   │──► O[CHAIN_W-1:0] ──► chain_o
          │      SELECT: {0, sel_q}  │    output / bypass stage, loads on a shift
          │      otherwise: chain_i  │
          └──────────────────────────┘
   ctl_i ──► ctl_q (token stage) ──► ctl_o (count decremented), and wait_q, cap_now

=============== ==== =================== =====================================================
port            dir  type                meaning
=============== ==== =================== =====================================================
``clk_i``       in   logic               clock
``rst_ni``      in   logic               active-low asynchronous reset
``data_i``      in   [SEG_W-1:0]         watched registers (into tap flops, no logic)
``ctl_i``       in   snap_ctl_t          token from the controller or the segment before
``chain_i``     in   [CHAIN_W-1:0]       chain data from the controller's head or the
                                         segment before
``ctl_o``       out  snap_ctl_t          token to the next segment or the controller:
                                         ``ctl_q`` with its capture count less one
``chain_o``     out  [CHAIN_W-1:0]       F the output stage ``O``
=============== ==== =================== =====================================================

Parameters: ``SEG_W`` (1 to 512), ``SEG_ID`` (8 bits), ``CHAIN_W`` (1, 2, 4, 8, 16, 32);
others stop elaboration. The register ``R`` is ``L = 32 * RW`` bits with
``RW = 1 + ceil(SEG_W / 32)`` words: a header word, then the data, then zeros to the word.

================ ===================================================================
bits of ``R``    loaded at a capture
================ ===================================================================
[7:0]            ``SEG_ID``
[17:8]           ``SEG_W`` (1 to 512)
[23:18]          0
[31:24]          0x5A, the header marker
[32+SEG_W-1:32]  ``data_i`` of the capture cycle, bit 0 first
above            0
================ ===================================================================

Flops: ``data_q`` and ``R`` and ``O`` are data (not reset); ``ctl_q`` (reset to the idle
token, all zero), the select bit ``sel_q`` (reset 1: every segment selected, matching the
reset configuration), and the capture countdown ``wait_q`` and ``wait_armed_q`` (reset 0)
are control.

The control token
-----------------

``snap_ctl_t`` (packed, 12 bits, from the MSB): ``mode`` [11:10] (0 SELECT, 1 DUMP,
2 TEST, 3 none), ``shift`` [9], ``cap`` [8], ``cnt`` [7:3] (capture countdown),
``lanes_log2`` [2:0] (log2 of the lanes in use in a dump, 0 to 5). The idle token is zero.

Each segment registers the token it receives (``ctl_q``) and acts on ``ctl_q`` in that
cycle; it passes ``ctl_q`` on, with ``cnt`` less one when ``cap`` is set and ``cnt`` is not
0, so the next segment sees the token one cycle later. The controller's ``chain_ctl_o`` is
a flop. So the token that leaves the controller in cycle ``t`` is seen by the segment at
chain position ``p`` (``p = SEGMENTS - 1 - i`` for segment ``i``) in cycle ``t + 1 + p``:

::

   cycle            t     t+1    t+2    ...   t+p+1  ...  t+N    t+N+1
   chain_ctl_o      tok
   seg N-1 (p=0)          tok
   seg N-2 (p=1)                 tok
   seg i                                      tok
   seg 0 (p=N-1)                                          tok
   ctl back (flop)                                               tok

The controller's ``chain_head_o`` is a flop one cycle behind the token: the head beat that
goes with the token of cycle ``t`` is on ``chain_head_o`` in cycle ``t + 1``, when the
first segment sees that token. Each segment's output stage ``O`` loads in every cycle its
``ctl_q`` has ``shift`` set:

============================ ===================================================
``ctl_q`` (shift set)        segment action at the end of the cycle
============================ ===================================================
SELECT                       ``sel_q <= chain_i[0]``; ``O <= {0, sel_q}``
DUMP, ``sel_q`` = 1          ``O <= R[CHAIN_W-1:0]``;
                             ``R <= {chain_i[lanes-1:0], R[L-1:lanes]}``
DUMP, ``sel_q`` = 0          ``O <= chain_i`` (bypass)
TEST                         ``O <= chain_i`` (bypass, every segment)
mode 3                       nothing
============================ ===================================================

``lanes = 2 ** ctl_q.lanes_log2``. Without ``shift``, ``O``, ``R`` and ``sel_q`` hold.
Because each segment acts one cycle after the one before it, and each hands on what it
held one cycle before, the ``k``-th shift of every segment belongs to the same beat ``k``
of one stream: the stream at the tail is the last segment's own stages followed, with no
gap, by the stream of the segment before it, and so on up to the head. A bypassed segment
adds no beat to the stream, only one cycle of latency (its ``O`` stage); a selected
segment adds ``L / lanes`` beats and the same one cycle. No path crosses more than one
segment: ``chain_o`` and ``ctl_o`` come from flops (``ctl_o`` through the 5-bit count
decrement), and each goes only to the next segment's flops.

Capture countdown
-----------------

A segment that sees ``cap`` with ``cnt = c`` captures ``c`` cycles later: with ``c = 0`` in
that cycle, else it loads ``wait_q = c - 1`` and captures when ``wait_q`` reaches 0,
counting down once a cycle. The controller sends ``cnt = SEGMENTS - 1``; the segment at
position ``p`` sees it in cycle ``t + 1 + p`` with ``cnt = SEGMENTS - 1 - p``, so every
segment captures in cycle ``t + SEGMENTS``, the same cycle whatever its position.
Capturing (``cap_now``) loads ``R`` in a selected segment at the end of that cycle from
``data_q``, which holds ``data_i`` of the cycle before. A segment past the
``SEGMENTS``-th sees ``cnt = 0`` and captures one cycle later per place. A capture and a
shift in the same cycle do not occur (the controller never sends them so; an assertion
checks it).

Capture pass and latency
------------------------

``A`` is the controller's accept cycle of a trigger (:doc:`ctrl`): for ``trig_i`` the
cycle after the one it is high on the pin (``trig_i`` lands in a flop first), for a
SW_TRIGGER command its S1 cycle, for the periodic timer its fire cycle. ``N = SEGMENTS``.

::

   cycle        T      A=T+1   A+1         A+2+p      A+N          A+N+1
   trig_i       1
   trig_q              1
   accept              1
   chain_ctl_o                 cap,cnt=N-1
   seg at p                                cap,N-1-p
   data_i                                             captured
   data_q                                                          data_i(A+N)
   cap_now                                                         1 (every segment)
   R                                                               loaded at the end

Every selected segment captures ``data_i`` of cycle ``A + SEGMENTS``, that is of cycle
``T + CAP_LAT`` with **CAP_LAT = SEGMENTS + 1** after the cycle ``trig_i`` is high (17 at
the defaults); for a SW_TRIGGER, ``SEGMENTS`` cycles after its S1 cycle; for the timer,
``SEGMENTS`` cycles after its fire cycle. The snapshot's time stamp is the time base in
that capture cycle ``A + SEGMENTS``.

Dump pass
---------

The dump follows the capture at once. The controller sends ``B`` DUMP tokens with
``shift`` set on consecutive cycles ``t = A + N + 1`` to ``t + B - 1``, each carrying the
active ``lanes_log2``; its head carries zeros. ``B`` is the number of beats of the active
selection:

::

   B = sum over selected segments i of  32 * RW(i) / lanes,   RW(i) = 1 + ceil(SEG_W_TAB[i] / 32)

Beat ``k`` of the stream is in the controller's tail flop in cycle ``t + N + 2 + k``, and
the token that comes back frames it: the controller takes exactly the beats whose token
comes back with ``shift`` set, ``lanes`` bits each (lane 0 the oldest bit). The stream is
the records of the selected segments in segment order, segment 0 first, each record ``L``
bits from its bit 0 (the header word first, then the data from bit 0). A record fills
whole 32-bit words, so word ``w`` of the payload is beats ``w * 32 / lanes`` to
``(w + 1) * 32 / lanes - 1``.

::

   cycle         t      t+1          t+N-i+k          t+N+1+k         t+N+2+k
   chain_ctl_o   tok0   tok1 ...
   seg i ctl_q                       tok k
   seg 0 O                                            beat k
   tail flop                                                          beat k (taken)

Dump length, exact (the chain's part): the first DUMP token leaves in cycle ``t`` and the
last beat is in the tail flop in cycle ``E = t + B + N + 1``:

::

   DUMP_CYCLES = B + SEGMENTS + 2

``B`` beats with no bubble, one stage per segment (selected or bypassed: ``SEGMENTS``), one
for the head flop and one for the tail flop. At the defaults (16 segments of 64 bits, all
selected, 8 lanes): ``RW = 3``, ``B = 16 * 96 / 8 = 192``, ``DUMP_CYCLES = 210``. The
controller measures it on every dump (``REG_DUMP_CYCLES``, :doc:`registers`); a chain with
a segment missing gives one less. The snapshot is complete three cycles after ``E``
(:doc:`ctrl`): the whole trigger-to-done time from ``trig_i`` in cycle ``T`` is

::

   done cycle = T + 2 * SEGMENTS + B + 6     (header line written; 230 cycles at the defaults)

Select pass
-----------

Runs at the landing of a COMMIT whose select mask differs from the active one, and never
during a dump (a commit lands only while the controller is idle, :doc:`ctrl`). With the
landing in cycle ``L`` the controller sends ``SEGMENTS`` SELECT tokens with ``shift`` in
cycles ``t = L + 1`` to ``L + N``, and head beat ``k`` (lane 0, other lanes 0) is bit
``k`` of the new mask. After the pass segment ``i`` holds mask bit ``i``; segment ``i``
takes its bit at its last shift, in cycle ``L + 2N - i``, so every select bit is new at the
end of cycle ``L + 2N``. The old select bits come out at the tail, segment 0's first:
readback beat ``k`` (lane 0), in the tail flop in cycle ``t + N + 2 + k``, is the old bit
of segment ``k``; the controller keeps them in ``REG_SEL_READBACK``. The pass ends with the
last readback beat, in cycle ``L + 2N + 2``; the controller is idle from ``L + 2N + 3``.
A chain that does not return all ``SEGMENTS`` readback beats ends the pass at a watchdog,
``SEGMENTS + 80`` cycles after the last SELECT token's cycle (``L + 2N + 80``), with the
fault CHAIN_LENGTH (record position 0, seen 0); a chain of ``snap_seg`` always returns
them.

::

   cycle        L       L+1 .. L+N        L+2 .. L+N+1     L+N+3 .. L+2N+2
   land         1
   chain_ctl_o          SELECT tokens
   chain_head_o                           mask[0..N-1]
   tail flop                                               old sel[0..N-1]

Chain-length test
-----------------

Started by a write of ``REG_CHAIN_TEST``: in its S1 cycle when the controller is idle and
no commit lands in that cycle, else pending until the first such cycle (the start cycle
``Y``; a trigger in ``Y`` is missed). The controller sends two TEST tokens with ``shift`` in
cycles ``t = Y + 1`` and ``t + 1``; head beat 0 is the complement of the marker, head beat
1 the marker, on all ``CHAIN_W`` lanes. The marker has lane ``j`` = ``j mod 2`` (…1010,
0xAA…AA cut to ``CHAIN_W`` bits). Every segment bypasses in TEST mode, so the beats come
back after one stage per segment:

::

   cycle        Y      t=Y+1   t+1     t+2     ...   t+F+2        t+F+3
   chain_ctl_o         TEST    TEST
   chain_head_o                ~marker marker
   tail flop                                         ~marker      marker

The length found ``F`` is the number of cycles from ``t`` to the first beat coming back,
less 2 (``F = SEGMENTS`` on a correct chain, which the result compares with). The test
ends in the cycle the second beat comes back (``t + F + 3``) or, when fewer than two beats
come back, in cycle ``t + 80`` (then the result says not returned, pattern not good and
``F`` is 0). The result (``REG_CHAIN_LEN``, from the cycle after the end cycle; the
controller is idle from then too): ``F``, returned, the pattern check (beat 0 equal to the
complement and beat 1 to the marker on all lanes), and ended. A result other than returned,
pattern good and ``F = SEGMENTS`` is the fault CHAIN_LENGTH. The test does not change the
select bits or the registers ``R``.
