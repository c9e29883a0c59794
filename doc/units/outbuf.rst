Output buffer (nrc_outbuf)
==========================

The output buffer is the only place in a beam that accepts backpressure. It
stores beats from the framer in one 256 x 128 single-port RAM (``nrc_ram_1p``,
the ``fakeram_256x128`` macro in layout), which holds two frames of the
longest format. The per-beat sideband (``tuser`` and ``tlast``) is kept in
flops beside the RAM so that an entry already written can be marked without a
RAM access. The stream is driven from a two-entry output register, so
``tvalid``, ``tdata``, ``tuser`` and ``tlast`` all come from flops.

Ports
-----

All ports are in the core clock domain. The buffer has no flush.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``clk_i``
     - in
     - logic
     - core clock
   * - ``rst_ni``
     - in
     - logic
     - asynchronous reset, active low
   * - ``beat_i``
     - in
     - ``beat_t``
     - beat from the framer, at most one every 8 cycles
   * - ``m_axis_tvalid_o``
     - out
     - logic
     - AXI4-Stream valid
   * - ``m_axis_tready_i``
     - in
     - logic
     - AXI4-Stream ready
   * - ``m_axis_tdata_o``
     - out
     - [127:0]
     - ``beat_t.data``
   * - ``m_axis_tuser_o``
     - out
     - [4:0]
     - ``beat_t.user``, bit 4 possibly set here
   * - ``m_axis_tlast_o``
     - out
     - logic
     - ``beat_t.last``, possibly set here
   * - ``status_o``
     - out
     - ``outbuf_status_t``
     - event pulses and fill level

Normal operation
----------------

Beats leave in the order they arrived. The RAM is addressed by a write pointer
and a read pointer, and the RAM level is the number of entries written and not
yet read (0 to 256). The RAM is full at level 256.

A beat with ``valid`` set is written in its own cycle if the RAM is not full at
the start of that cycle. The write has priority over a read. The upstream rate
is at most one beat every 8 cycles, so the read side keeps at least 7 cycles of
every 8.

In a cycle without a write, a read is issued when the RAM is not empty and the
output register will have room for the word when it returns one cycle later.
Counting the entry held, the word in flight and the one leaving on this
cycle's handshake, at most two entries are ever owned by the output register,
and a read can be issued in every cycle of a continuous transfer. The sideband
of an entry is captured when its read is issued. The head of the output
register drives the stream. It changes only when it is empty or accepted
(``tvalid`` and ``tready`` both high), so a stalled consumer sees a stable
beat.

``status_o.level`` is the number of beats held in the RAM, in flight and in the
output register (0 to 258). It reads 0 after reset.

Overflow
--------

A beat that finds the RAM full is dropped. The buffer then enters a discard
state in which every further beat is dropped until a frame start arrives that
finds the RAM not full. That beat is written with ``user[4]`` (overflow) set,
and the discard state ends. A dropped frame start does not end the discard
state, so a frame that still finds the RAM full is dropped whole.

When a beat that is not a frame start finds the RAM full, the entry written
last is given ``tlast`` and ``user[3]`` (truncated) in its sideband flops, so
the cut frame still ends as a packet. When the dropped beat is a frame start,
the entry written last ends the previous frame and is left unchanged. Beats
dropped in the discard state never change an entry.

The entry written last is always still in the RAM when it is marked. The RAM
is full at the start of the cycle, so all 256 entries, the newest included,
are unread, and a read issued in that cycle takes the oldest. An entry that has
already been read is therefore never marked, and the RTL asserts this.

.. list-table::
   :header-rows: 1

   * - event
     - pulse
   * - ``status_o.overflow``
     - every beat that finds the RAM full
   * - ``status_o.lost_beat``
     - every beat that is not written, whether it found the RAM full or arrived in the discard state

Both pulses come from registers, one cycle after the beat that causes them.
The register bank turns ``overflow`` into the sticky EVENT[0] bit and the
interrupt, and counts ``lost_beat`` in CNT_LOST_BEATS.

Overflow at a frame boundary
----------------------------

Take 128-beat frames. ``tready`` falls while the last two beats of frame A are
in the output register. Frames B and C then fill the RAM exactly, and the
first beat of D finds it full. This beat is a frame start, so the last beat of
C is not marked and C is delivered complete. D is dropped whole and the next
frame written carries the overflow flag.

Reset
-----

Reset empties the RAM and the output register, drops ``tvalid`` and ends the
discard state. ``tuser`` and ``tlast`` of the output register reset to 0. The
RAM contents and the sideband flops are not reset, as no entry is read before
it is written.

Assertions
----------

The RTL checks that ``tvalid``, ``tdata``, ``tuser`` and ``tlast`` hold while
``tvalid`` is high and ``tready`` low, that no write is made to a full RAM, no
read from an empty one, and no read in a write cycle, that the output register
never holds more than two entries, that input beats are at least 8 cycles
apart, and that a marked entry has not been read.

Test plan
---------

The unit testbench in ``dv/unit/outbuf`` compares every accepted beat, the
status pulses and the level against a model of this specification written in
the testbench.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``random_stall``
     - random frames and random ``tready``
   * - ``long_stall``
     - ``tready`` low for long spans, filling the RAM without overflow
   * - ``overflow``
     - ``tready`` low until overflow in mid-frame, then recovery
   * - ``boundary_overflow``
     - the overflow at a frame boundary described above
   * - ``overflow_repeat``
     - several frames dropped whole while the RAM stays full
   * - ``reset_traffic``
     - reset in mid-traffic and a beat in the first cycle after reset
