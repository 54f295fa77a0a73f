Port front end
==============

Each of the eight ports has its own front end. It registers the XGMII receive
word, finds the start of each frame, drops the preamble, realigns the frame so
that its first byte is in lane 0, ends the frame at /T/, checks its length and
CRC-32 and stamps it with the time base. The front end has no storage beyond its
pipeline and never applies backpressure: the parser takes every word in the
cycle it is presented.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Signal
     - Dir
     - Description
   * - ``xgmii_rxd_i``, ``xgmii_rxc_i``
     - in
     - XGMII receive data and control, lane i in bits 8i+7:8i and control
       bit i
   * - ``tb_i``
     - in
     - time base outputs, of which ``now``, ``tap``, ``half_incr`` and ``step_cnt``
       are used
   * - ``cfg_i``
     - in
     - ``enable``, ``max_len`` (bytes, including the FCS) and ``corr_ps``
       (signed static correction in ps)
   * - ``init_done_i``
     - in
     - high once the table initialization sweeps have finished
   * - ``word_valid_o``, ``word_o``
     - out
     - one frame word (``klt_fword_t``) per cycle while a frame is delivered
   * - ``start_o``
     - out
     - timestamp, key, step count, port number and upper offset of the frame
       (``klt_fstart_t``), valid in the cycle of the word with ``sof`` = 1
   * - ``verdict_valid_o``, ``verdict_o``
     - out
     - result of the frame checks (``klt_fverdict_t``), one per delivered
       frame
   * - ``cnt_o``
     - out
     - counter increments (``klt_fe_cnt_t``), each field valid for one cycle
   * - ``busy_o``
     - out
     - high while the front end holds part of a frame (see `Busy`_)

Cycle numbering
---------------

Cycle c of a port is the cycle in which a word is presented on
``xgmii_rxd_i``/``xgmii_rxc_i``. The word is sampled at the rising edge that
ends cycle c. The time base value of cycle c is the value that ``tb_i`` carries
during the same cycle, and T(c), H(c), K(c) and N(c) below stand for
``tb_i.now``, ``tb_i.half_incr``, ``tb_i.tap`` and ``tb_i.step_cnt`` in cycle
c. In the product ``tb_i`` comes from the time base, whose outputs are
registers. S denotes the cycle in which a frame's /S/ character is presented.

Frame delineation
-----------------

A frame starts with /S/ (0xFB with its control bit set) in lane 0 or lane 4.
The seven bytes that follow /S/ are taken as preamble and start frame
delimiter and are dropped without a check. Frame byte 0 is the eighth byte
after /S/, and frame byte i is delivered in lane i mod 8 of frame word
floor(i/8), so a start in lane 4 is shifted by four lanes. If /S/ is present in
both lane 0 and lane 4 of one word, the one in lane 0 is taken.

Within a frame, /E/ (0xFE with its control bit set) marks an error and the
frame continues. Its byte is delivered as data 0xFE. Any other control
character ends the frame in its lane. That character is normally /T/ (0xFD).
An /S/ ends the earlier frame as truncated and starts a new one. Any other
control character, such as idle, ends the frame with an error. The bytes
before the ending character are the frame's last bytes, except when a frame
that started in lane 0 is ended by an /S/ in lane 4. The four bytes before that
/S/ are then lost and not counted in the length.

The length of a frame is its byte count including the FCS. The last word
carries ``eof`` = 1 and ``nbytes`` = 1 to 8, and every other word carries
``nbytes`` = 8. When the ending character falls in lane 0 of a word, the
previous word is the last one, with ``nbytes`` = 8. A frame with no byte at all
(the ending character is the first byte after the preamble) delivers nothing.

Output timing
-------------

Frame word j of a frame that is accepted appears on ``word_o`` in cycle S + 8 +
j, whatever the start lane. Words of one frame come in consecutive cycles, and
two frames never overlap. ``verdict_valid_o`` is high exactly three cycles
after the cycle of the word with ``eof`` = 1. ``start_o`` is updated before the
first word of a frame and holds its value until the first word of the next
accepted frame, except ``upper_offset``, which follows ``tb_i.half_incr`` in
every cycle.

Acceptance
----------

The front end registers ``cfg_i`` at its input every cycle, also during reset,
and acts on the registered copy, which holds ``cfg_i`` of the previous cycle.
The rules of this section and of `Static correction`_ therefore apply to the
value of ``cfg_i`` one cycle earlier than the cycle they name.

The front end decides on each frame in cycle S + 4. The frame is accepted when,
in that cycle, ``enable`` = 1, ``init_done_i`` = 1 and no conversion of the
static correction is running. ``max_len`` is sampled in the same cycle and
holds for the whole frame. Changes of ``enable`` and ``max_len``
therefore never affect a frame that has already started. A frame that is not
accepted delivers no word, no start record and no verdict, and is counted as a
discard.

Timestamps
----------

C is the static correction in 64.16 ns (see `Static correction`_), and L4 is 1
for a frame that starts in lane 4 and 0 otherwise. All sums are taken modulo
2^80.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Value
   * - ``start_o.ts``
     - T(S) + L4 * H(S) + C, the time of the column that holds /S/
   * - ``start_o.key``
     - K(S) + L4, the tap time of that column
   * - ``start_o.step_cnt``
     - N(S)
   * - ``start_o.port``
     - the port number
   * - ``start_o.upper_offset``
     - ``tb_i.half_incr`` of the current cycle, the offset from lanes 0 to 3
       of a word to lanes 4 to 7
   * - ``word_o.ts`` of word j
     - T(S + 1 + j) + L4 * H(S + 1 + j) + C, the time of the column that
       holds frame bytes 8j to 8j+3 (lanes 0 to 3 of the word)

Lanes 4 to 7 of a word lie in the next column, whose time is taken as
``word_o.ts`` plus the time base's half increment. The timestamp of a later
column is never below that of an earlier one, within a frame and between
frames, unless a negative step of the time base was taken between the two
columns. ``start_o.step_cnt`` is N(S) and does not follow a step taken later in
the frame.

Static correction
-----------------

``corr_ps`` is converted once to C = round(corr_ps * 65.536) in units of
2^-16 ns. The conversion is exact for every 32-bit value, and the product is
never exactly halfway between two units, so no tie rule is needed. For example,
1 ps gives 66, 7 ps gives 459 and -1,000 ps gives -65,536.

A conversion starts in the first cycle w in which ``enable`` = 0 and
``corr_ps`` differs from the value last converted (zero after reset). It keeps
the port closed in cycles w + 1 to w + 50, and frames accepted from cycle w + 51
on use the new C. A change of ``corr_ps`` during a conversion restarts it. A
change while the port is enabled has no effect until the port is disabled,
which keeps the timestamps of a running port from stepping. If a frame
accepted before the port was disabled is still being received, the new value
is taken at the end of that frame instead, which delays the end of the
conversion.

Frame checks
------------

The verdict carries the frame length and these flags. ``good`` is 1 when none
of the others is set. Each flag is independent of the others.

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
     - an /E/ was delivered in the frame, or the frame ended at a control
       character other than /T/ and /S/
   * - ``truncated``
     - the frame ended at an /S/

A frame that grows past ``max_len`` is cut. Its last word is the one in which
the byte count first exceeds ``max_len``, delivered whole with ``eof`` = 1, and
the rest of the frame is discarded. The length of a cut frame is the number of
bytes delivered, 8 * (floor(max_len / 8) + 1). A frame that ends within that
word, also with its ending character in lane 0 of the next word, is not cut,
and it is oversize only if its length exceeds ``max_len``.
``length`` saturates at 16,383.

Counters
--------

``cnt_o`` fields are increments that are valid for one cycle each. Several
fields can be set in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Increment
   * - ``frame``
     - one per verdict, in the cycle of ``verdict_valid_o``
   * - ``bytes``
     - the length of a good frame, with its ``frame`` increment, else zero
   * - ``crc_err``, ``runt``, ``oversize``, ``err_char``, ``truncated``
     - one per verdict with that flag, with its ``frame`` increment
   * - ``runt``
     - also one for an accepted frame with no byte, which has no verdict, in
       cycle S + 10
   * - ``link_fault``
     - one per word with a sequence ordered set (0x9C with its control bit
       set) in lane 0 or lane 4, two cycles after the word's cycle
   * - ``discard``
     - one per frame that is not accepted, in cycle S + 5

Increments caused by words presented before a change of the group's mode are
still presented after it, and are counted on the front end's own port.

Gaps between frames
-------------------

Back-to-back frames at the 25GbE minimum gap are delivered without loss. An
/S/ in lane 4 of the word that holds the /T/ of a frame that started in lane 0
is closer than the minimum gap allows. The earlier frame then ends as
truncated at the end of the word before, and the bytes of that word before
/T/ are lost. The new frame is received normally.

Busy
----

A frame is held from cycle S + 1 until it finishes. Up to and including its
decision in cycle S + 4 it is held only in cycles in which the registered
``enable`` is 1. A frame that is not accepted finishes at its decision. An
accepted frame finishes in the cycle of its verdict, or in cycle S + 10 when it
has no byte. ``busy_o`` is high in cycle c when some frame is held in cycle c.
A disabled port is therefore never busy, and traffic on the port cannot hold
off a change of its group's mode.

Reset
-----

``rst_ni`` clears the pipeline, the frame state and the counters, and sets the
correction C to zero. Every frame that has started before or during the reset is
lost. A frame whose /S/ is presented in the first cycle after the release is
received normally.
