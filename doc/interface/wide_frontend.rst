100G front end
==============

Each port group g has one wide front end (``klt_port_fe100``). In 100G mode it
receives the group's CGMII-style stream of 32 bytes per cycle on the four lane
interfaces of ports 4g to 4g+3, finds the frames, checks their length and
CRC-32 and stamps them with the time base. It acts as port 4g and uses that
port's settings. Frame data starts at a lane boundary, so no byte is moved
between lanes. Up to four 8-byte blocks are delivered per cycle, and a cycle
can carry the end of one frame and the start of the next. The unit has no
storage beyond its pipeline and never applies backpressure.

In 25G mode the top presents idle on its lanes, so the unit holds no frame and
counts nothing.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Signal
     - Dir
     - Description
   * - ``xgmii_rxd_i[i]``, ``xgmii_rxc_i[i]``
     - in
     - lane word i (0 to 3) with its eight control bits, carrying bytes 8i to
       8i+7 of the 32-byte word, byte k of the lane in bits 8k+7:8k and
       control bit k
   * - ``tb_i``
     - in
     - time base outputs, of which ``now``, ``tap``, ``half_incr`` and
       ``step_cnt`` are used
   * - ``cfg_i``
     - in
     - settings of port 4g: ``enable``, ``max_len`` and ``corr_ps``
   * - ``init_done_i``
     - in
     - high once the table initialization sweeps have finished
   * - ``blocks_o``
     - out
     - up to four frame blocks per cycle (``klt_fwide_t``), block i valid
       when ``valid[i]`` = 1
   * - ``start_o``
     - out
     - start record of the frame (``klt_fstart_t``), valid in the cycle of
       the block with ``sof`` = 1
   * - ``verdict_valid_o[1:0]``, ``verdict_o[1:0]``
     - out
     - frame verdicts (``klt_fverdict_t``) in two slots
   * - ``cnt_o[1:0]``
     - out
     - counter increments (``klt_fe_cnt_t``) in two slots, each field valid
       for one cycle
   * - ``busy_o``
     - out
     - high while the unit holds part of a frame

The ``Group`` parameter gives g.

Cycle numbering
---------------

Word c is the 32-byte word presented on the four lane interfaces in cycle c.
It is sampled at the rising edge that ends cycle c. T(c), H(c), K(c) and N(c)
stand for ``tb_i.now``, ``tb_i.half_incr``, ``tb_i.tap`` and
``tb_i.step_cnt`` in cycle c. The quarter increment is Q(c) = floor(H(c) / 2)
in units of 2^-16 ns. S denotes the cycle whose word holds a frame's /S/, and b
the lane of that /S/.

Frame delineation
-----------------

The control characters are those of the 25G ports: /S/ (0xFB), /T/ (0xFD),
/E/ (0xFE), idle (0x07) and sequence (0x9C), each with its control bit set.
An /S/ starts a frame when all of these hold:

* it is in byte 0 of a lane
* no /S/ in byte 0 of a lower lane of the same word starts a frame
* it is in lane 0 or lane 3, or the previous word has no frame start in lane 3

Every other /S/ is an error character and is treated exactly like /E/. The
third condition keeps two first blocks out of one cycle. Good traffic never
meets these limits, because a frame with its preamble and gap spans at least
80 bytes. A start does not depend on the port's settings or on whether an
earlier frame was accepted.

The seven bytes after /S/ in its lane are taken as preamble and start frame
delimiter and are dropped without a check. Frame byte 0 is byte 0 of lane b+1
of word S, or of lane 0 of word S+1 when b = 3. Frame bytes follow in order
across lanes and words. Within a frame, an error character marks an error and
the frame goes on, and its byte is delivered as data (0xFE for /E/, 0xFB for
an /S/). Any other control character ends the frame at its byte. That
character is normally /T/, which may be in any byte of a lane. An /S/ that
starts a frame ends the earlier frame as truncated. Any other control
character, such as idle, ends the frame with an error. The bytes before the
ending character are the frame's last bytes.

Outside a frame, framing ignores every character other than a starting /S/,
including /T/, /E/ and the rest of a frame that was cut or not accepted.

Blocks
------

Frame block j carries frame bytes 8j to 8j+7, byte k of the block in bits
8k+7:8k of ``data``. Because a frame starts at a lane boundary, every block of
a frame comes from exactly one lane of one word, and block i of ``blocks_o``
carries lane i. A block of an accepted frame from lane i of word c is
presented in cycle c + 5 with ``valid[i]`` = 1. The first block of a frame has ``sof`` = 1. The last has
``eof`` = 1 and ``nbytes`` = 1 to 8, and every other block has ``nbytes`` = 8.
When the ending character is in byte 0 of a lane, the block before it is the
last one, with ``nbytes`` = 8. That block may be lane 3 of the previous word.

A frame that ends in lane i leaves lanes i+1 to 3 free for the next frame, so
one cycle can carry the last block of one frame in a lower lane and the first
block of the next in a higher lane. At most one block with ``sof`` = 1 and at
most two blocks with ``eof`` = 1 appear in one cycle.

Bytes at positions ``nbytes`` to 7 of a last block, and every field of a block
with ``valid[i]`` = 0, are unspecified.

Frame start record
------------------

``start_o`` takes the start record of a frame in the cycle of its first block
and holds it until the first block of the next accepted frame. C is the static
correction in 64.16 ns. All sums are taken modulo 2^80.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Value
   * - ``ts``
     - T(S) + b * Q(S) + C
   * - ``key``
     - K(S) + 1 when b is 2 or 3, else K(S)
   * - ``step_cnt``
     - N(S)
   * - ``port``
     - 4g
   * - ``upper_offset``
     - floor(H(S) / 4), the offset from bytes 0 to 3 of a block to bytes 4
       to 7

Block timestamps
----------------

The ``ts`` of the block of lane i of word c is T(c) + i * Q(c) + C, the time
of the column that holds the lane's bytes 0 to 3. Blocks of one frame
therefore keep their own wire time, and a time-base step in mid-frame shows
in the blocks after it. Because 3 * Q(c) is below the increment, the
timestamp of a later column is never below that of an earlier one, within a
frame and between frames, unless a negative step of the time base was taken
between the two columns. ``step_cnt`` of the start record is N(S) and does not
follow a step taken later in the frame.

Acceptance
----------

The unit registers ``cfg_i`` at its input every cycle, also during reset, and
acts on the registered copy, which holds ``cfg_i`` of the previous cycle. The
rules of this section and of `Static correction`_ therefore apply to the value
of ``cfg_i`` one cycle earlier than the cycle they name.

The unit decides on each frame in cycle S + 2. The frame is accepted when, in
that cycle, ``enable`` = 1, ``init_done_i`` = 1 and no conversion of the
static correction is running. ``max_len`` is sampled in the same cycle and
holds for the whole frame. A frame that is not accepted delivers no block, no
start record and no verdict, and is counted as a discard.

Static correction
-----------------

``corr_ps`` is converted to C by the same rule and with the same timing as at
the 25G front end (section Port front end, Static correction). A conversion
starts in the first cycle w in which ``enable`` = 0 and ``corr_ps`` differs
from the value last converted, keeps the port closed in cycles w + 1 to w + 50,
and frames accepted from cycle w + 51 on use the new C. If a frame accepted
before the port was disabled has its last block in word w + 48 or later, the
conversion ends instead in cycle E + 3, where E is the cycle of that word (see
`Frame checks`_). The port is closed up to that cycle, and frames accepted
after it use the new C.

Frame checks
------------

Let E be the cycle of the word that holds the last block of a frame, j the
index of that block and n its ``nbytes``. The length of the frame is 8j + n
bytes including the FCS, saturated at 16,383. The verdict carries the length
and the flags below. ``good`` is 1 when none of the others is set. Each flag is
independent of the others.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Flag
     - Set when
   * - ``crc_err``
     - the frame ended at /T/, was not cut, and the CRC-32 over all its bytes
       including the FCS does not leave the residue 0xDEBB20E3 (Ethernet CRC,
       reflected, initial value 0xFFFFFFFF)
   * - ``runt``
     - the length is below 64
   * - ``oversize``
     - the length is above ``max_len``, or the frame was cut
   * - ``err_char``
     - an error character was delivered in the frame, or the frame ended at
       a control character other than /T/ and a starting /S/
   * - ``truncated``
     - the frame ended at a starting /S/

A frame that grows past ``max_len`` is cut. Its last block is block
floor(``max_len`` / 8), the one in which the byte count first exceeds
``max_len``, delivered whole with ``eof`` = 1, and the rest of the frame is
discarded. The length of a cut frame is 8 * (floor(``max_len`` / 8) + 1). A
frame whose ending character lies in that block, or in byte 0 of the lane
after it, is not cut, and it is oversize only if its length exceeds
``max_len``. A cut frame has neither ``crc_err`` nor ``truncated``, and has
``err_char`` only for error characters in its delivered bytes.

A frame with no byte (the character after its start frame delimiter ends it)
delivers nothing and has no verdict. It is counted as a runt when it is
accepted and as a discard otherwise.

Verdicts
--------

The verdict of a frame is presented in cycle E + 6, one cycle after its last
block. At most two frames end in one word. A frame whose /S/ is in an earlier
word takes slot 0. A frame whose /S/ is in word E takes slot 0 when no earlier
frame ends in word E, and slot 1 otherwise. Slot 1 is therefore used only when
two frames end in one word, and ``verdict_valid_o[1]`` = 1 implies
``verdict_valid_o[0]`` = 1.

For example, frame A is open, word c holds an /S/ in lane 1 and a /T/ in byte
3 of lane 3. A ends with its block of lane 0, truncated. Frame B consists of
lane 2 and three bytes of lane 3 and is a runt. Both last blocks are presented
in cycle c + 5, and in cycle c + 6 slot 0 carries A's verdict and slot 1
carries B's.

Counters
--------

The increments of a verdict are presented with the verdict. The other
increments of word c (its link fault, and the runt or discard of a frame whose
/S/ it holds) are presented in cycle c + 6. Several fields can be set in the
same cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Slot
     - Increment
   * - ``frame``
     - verdict's
     - one per verdict, with the verdict
   * - ``bytes``
     - verdict's
     - the length of a good frame, with its ``frame`` increment, else zero
   * - ``crc_err``, ``runt``, ``oversize``, ``err_char``, ``truncated``
     - verdict's
     - one per verdict with that flag, with its ``frame`` increment
   * - ``runt``
     - 0 or 1
     - one for an accepted frame with no byte whose /S/ is in word c, in slot
       1 when an earlier frame ends in word c, else in slot 0
   * - ``link_fault``
     - 0
     - one per word with a sequence character (0x9C with its control bit set)
       in byte 0 of at least one lane
   * - ``discard``
     - 0
     - one per frame that is not accepted, whose /S/ is in word c

The register block adds both slots to port 4g's counters. Increments caused by
words presented before a change of the group's mode are still presented after
it, and are counted on port 4g.

Busy
----

A frame is held from cycle S + 1 until it finishes. Up to and including its
decision in cycle S + 2 it is held only in cycles in which the registered
``enable`` is 1. A frame that is not accepted finishes at its decision. An
accepted frame finishes in the cycle of its verdict, or in cycle S + 6 when it
has no byte. ``busy_o`` is high in cycle c when some frame is held in cycle c.
A disabled port is therefore never busy, and traffic on the lanes cannot hold
off a change of the group's mode.

Reset
-----

``rst_ni`` clears the pipeline, the frame state, the counters and the memory
of a start in lane 3, and sets C to zero. Every frame that has started before
or during the reset is lost, and nothing of it is presented after the release.
A frame whose /S/ is presented in the first cycle after the release is
received normally.
