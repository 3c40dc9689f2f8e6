Units
=====

Every unit has ``clk_i`` and ``rst_ni``; control flops are reset, data flops are not
(except the packer's staging register, whose bits above the occupancy must read 0). "F"
marks an output driven by a flop, "E" a combinational output of the E stage. Widths:
``NF = NUM_FIELDS``, ``NSEG = 3 + NF``, ``SEG_W = 69`` (``TC_SEG_W``, the widest segment),
``SEG_LEN_W = 7``, ``LEN_W = 9`` (``TC_LEN_W``, bundle lengths up to 511), ``PW`` the
stream-position width of :doc:`ring`.

Compare (``tcomp_compare``): stages C and L
-------------------------------------------

Parameters ``RECORD_W``, ``NUM_FIELDS``, ``FIELDS``. Inputs are the I-stage flops; outputs
are the L-stage flops, seen by the encoder in the record's E cycle.

================ ==== ===================== ====================================================
port             dir  type                  meaning
================ ==== ===================== ====================================================
``valid_i``      in   logic                 I: the cycle has a record
``rec_i``        in   [RECORD_W-1:0]        I: the record
``trig_i``       in   logic                 I: ``trig_i`` of the cycle
``time_i``       in   [63:0]                I: the time of the cycle
``l_valid_o``    out  logic                 F the cycle has a record
``l_same_o``     out  logic                 F valid and equal to the reference
``l_trig_o``     out  logic                 F ``trig_i`` of the cycle
``l_time_o``     out  [63:0]                F its time
``l_full_o``     out  [RECORD_W-1:0]        F the record if valid, else the reference (the
                                            sync token's record)
``l_changed_o``  out  [NF-1:0]              F changed-field bitmap (0 when not valid)
``l_code_o``     out  [NF-1:0][SEG_W-1:0]   F field ``f``'s code in the record token (flag at
                                            bit 0 for delta fields), zero above its length
``l_len_o``      out  [NF-1:0][6:0]         F its length ``len_f`` (0 when not changed)
``l_rec_len_o``  out  [LEN_W-1:0]           F ``1 + NF + sum(len_f)``, the record token's
                                            length
================ ==== ===================== ====================================================

The reference resets to 0 and takes ``rec_i`` at the end of every C cycle with ``valid_i``.

Encode (``tcomp_encode``): stage E
----------------------------------

Parameters ``RECORD_W``, ``NUM_FIELDS``, ``FIELDS``, ``WORD_W``, ``PW``. The L-stage inputs
are the compare unit's outputs of the same names.

================= ==== ===================== ===================================================
port              dir  type                  meaning
================= ==== ===================== ===================================================
``clear_i``       in   logic                 ARM: position 0, no open run, the next captured
                                             cycle is a sync; takes no cycle
``cap_i``         in   logic                 this E cycle is captured
``stop_i``        in   logic                 this cycle is the stop: close the open run, end
                                             the stream (never with ``cap_i``)
``trig_i``        in   logic                 the captured cycle is a trigger cycle
``sync_words_i``  in   [15:0]                active ``sync_words``
``l_*_i``         in   (as compare)          the L-stage outputs of the compare unit
``sync_o``        out  logic                 E this captured cycle is a sync cycle
``pos_o``         out  [PW-1:0]              F ``P_t``: stream position of this cycle's bundle
                                             (modulo ``2^PW``)
``bnd_valid_o``   out  logic                 F a bundle (a captured cycle or the stop)
``bnd_end_o``     out  logic                 F it is the stop bundle
``bnd_val_o``     out  [NSEG-1:0][SEG_W-1:0] F segment values, zero above their lengths
``bnd_len_o``     out  [NSEG-1:0][6:0]       F segment lengths
``bnd_total_o``   out  [LEN_W-1:0]           F the bundle's length (sum of the segments)
``bnd_sync_o``    out  logic                 F the bundle holds a sync token
``bnd_trig_o``    out  logic                 F the bundle's cycle is a trigger cycle
``bnd_tok_pos_o`` out  [PW-1:0]              F stream position of its marker or sync token
                                             (``P_t`` plus the run close's length)
================= ==== ===================== ===================================================

The ``bnd_*`` outputs of the E cycle ``t`` are valid in cycle ``t + 1``. ``pos_o`` is the
flop the bundle length is added into: it moves at the end of every cycle with a bundle.

Capture (``tcomp_capture``): capture states on the E stage
----------------------------------------------------------

Parameters ``RING_WORDS``, ``WORD_W``, ``PW``, ``ROOM_MARGIN``, ``AUTO_ARM``.

================== ==== ============ ========================================================
port               dir  type         meaning
================== ==== ============ ========================================================
``arm_i``          in   logic        S1 ARM (REARM)
``disarm_i``       in   logic        S1 DISARM
``sw_trig_i``      in   logic        S1 SW_TRIGGER
``l_valid_i``      in   logic        the E cycle's record is valid (counters)
``l_trig_i``       in   logic        the E cycle's ``trig_i``
``trig_in_en_i``   in   logic        active ``trig_in_en``
``post_count_i``   in   [31:0]       active ``post_count`` (low 24 bits used; validated)
``pos_i``          in   [PW-1:0]     encoder ``pos_o``
``sync_i``         in   logic        encoder ``sync_o``
``drain_done_i``   in   logic        packer ``done_o``
``cap_o``          out  logic        E the cycle is captured
``stop_o``         out  logic        E the cycle is the stop
``clear_o``        out  logic        E ARM acts: clear encoder, packer and ring
``trig_o``         out  logic        E the captured cycle is a trigger cycle
``place_o``        out  logic        E the cycle places the trigger
``state_o``        out  tc_state_e   F IDLE, PRE, POST, DONE
``draining_o``     out  logic        F stopped, the pipeline draining
``placed_o``       out  logic        F a trigger placed since ARM
``stop_cause_o``   out  [1:0]        F 0 none, 1 post count, 2 room, 3 DISARM
``post_left_o``    out  [23:0]       F cycles still to capture in POST
``records_o``      out  [31:0]       F captured valid records (saturating)
``cycles_o``       out  [31:0]       F captured cycles (saturating)
``done_o``         out  logic        E DONE is entered at the end of this cycle
``room_stop_o``    out  logic        E the room rule stops this cycle (event ROOM_STOP)
================== ==== ============ ========================================================

Pack (``tcomp_pack``): stages O, S, P
-------------------------------------

Parameters ``RECORD_W``, ``NUM_FIELDS``, ``FIELDS``, ``WORD_W``. Inputs are the encoder's
``bnd_*`` outputs.

================= ==== ===================== ===================================================
port              dir  type                  meaning
================= ==== ===================== ===================================================
``clear_i``       in   logic                 ARM: drop the bundles in flight, empty the staging
                                             register
``bnd_valid_i``   in   logic                 a bundle
``bnd_end_i``     in   logic                 the stop bundle: write out what is held after it
``bnd_val_i``     in   [NSEG-1:0][SEG_W-1:0] segment values (zero above their lengths)
``bnd_len_i``     in   [NSEG-1:0][6:0]       segment lengths
``bnd_total_i``   in   [LEN_W-1:0]           their sum
``wr_o``          out  logic                 F a stream word this cycle
``word_o``        out  [WORD_W-1:0]          F the word (stream bit ``k`` of the word at bit
                                             ``k``; bits past the stream's end 0)
``word_bits_o``   out  [8:0]                 F stream bits in it (``WORD_W`` but for the last)
``done_o``        out  logic                 F the stop's last word is in ``word_o`` this cycle,
                                             or the stop left nothing to write
``occ_o``         out  [8:0]                 F bits held after this cycle's word
``ovf_o``         out  logic                 F the bits held would exceed ``STAGE_MAX``
================= ==== ===================== ===================================================

A bundle given in cycle ``t`` reaches P in ``t + 2``; its word, when it completes one, is on
``word_o`` in ``t + 3``. A cycle with ``bnd_valid_i`` low adds nothing (``b = 0``) and still
writes a word when the packer holds one in full. At most one word per cycle; after the stop
bundle the packer writes the bits it holds, one word per cycle, the last padded with zeros,
then raises ``done_o`` with that word. ``occ_o`` never exceeds ``STAGE_MAX`` (the proof of :doc:`format`); a
formal check of the packer can assume any bundle sequence whose windows meet the bound.

Ring (``tcomp_ring``)
---------------------

Parameters ``WORD_W``, ``RING_WORDS``, ``PW``.

=================== ==== ================= ======================================================
port                dir  type              meaning
=================== ==== ================= ======================================================
``clear_i``         in   logic             ARM: no valid word, position 0, table empty
``wr_i``            in   logic             packer ``wr_o``
``word_i``          in   [WORD_W-1:0]      packer ``word_o``
``word_bits_i``     in   [8:0]             packer ``word_bits_o``
``sync_push_i``     in   logic             encoder ``bnd_valid_o && bnd_sync_o``
``trig_place_i``    in   logic             the bundle's cycle placed the trigger
``tok_pos_i``       in   [PW-1:0]          encoder ``bnd_tok_pos_o``
``rd_req_i``        in   logic             S1 trace read (only in IDLE or DONE)
``rd_index_i``      in   [clog2(RING)-1:0] S1 ring word index (0 = oldest valid)
``rd_data_o``       out  [WORD_W-1:0]      the word, two cycles after ``rd_req_i``, held
``valid_o``         out  [clog2(RING):0]   F valid words
``wptr_o``          out  [clog2(RING)-1:0] F next position written
``words_o``         out  [31:0]            F stream words written (saturating)
``wrapped_o``       out  logic             F a word has been overwritten
``tail_o``          out  [8:0]             F stream bits of the newest word
``sync_valid_o``    out  logic             F a sync point is held
``sync_index_o``    out  [15:0]            F ring word index of the oldest sync point
``sync_bit_o``      out  [7:0]             F its bit
``trig_index_o``    out  [15:0]            F ring word index of the placed trigger's token
``trig_bit_o``      out  [7:0]             F its bit
=================== ==== ================= ======================================================

The index outputs are registered from the pointers (one cycle behind them); they are read in
DONE, where they do not move.

Configuration, status, slave
----------------------------

``tcomp_cfg`` is ``cmn_cfg_shadow`` with ``land_en_i`` tied high and the validation of
:doc:`registers`; ``tcomp_status`` is ``cmn_status_bank`` with the two events, its record
(events, REG_WORDS_WRITTEN) and the ``trig_o`` flop; ``tcomp_slave`` is the register map on
``cmn_reg_front``, ``cmn_reg_decode`` and ``cmn_time_regs``. Their ports follow the common
pieces (:doc:`../common/index`).
