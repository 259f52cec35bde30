=====================================================
ucalegon-switch: trace capture and replay (ucs_trace)
=====================================================

:Scope: ``ucs_trace``, a companion block that records the pins of one switching element in
        a running network and plays recordings back into a rebuilt element, comparing its
        outputs with the recording cycle by cycle.
:Related: the element specification (ucalegon-switch: switching element and fabric),
          sections "Pins" and "Frame timing".

.. contents::
   :local:
   :depth: 1

1. Overview
===========

::

             tap_* (74 pins: 38 element inputs, 36 element outputs)
                  |
                  v                                  +-----------------+
            +-----------+  vector(t)   +----------+  |  capture RAM    |
            | tap reg   |--------------| capture  |->|  CAP_DEPTH x W  |
            | (S1)      |---+          | coder    |  +-----------------+
            +-----------+   |          | trigger  |          ^
              ^  loop       |          +----------+          |
              |  (CAP_LOOP) |                                |  indirect access
              |             v                                |  (MEM_ADDR,
            +-----------+  actual  +-----------+             |   MEM_DATA0..2)
   drv_* <--| drive reg |--------->| comparator|      +-------------+
   (38 pins)| expander  | expected | delay,mask|      | APB3 slave  |<--> APB
            | read-ahead|--------->| counters  |      | registers   |--> irq
            +-----------+          +-----------+      +-------------+
                  ^                                          |
            +-----------------+                              |
            |  replay RAM     |<-----------------------------+
            |  RPL_DEPTH x W  |
            +-----------------+

The block taps 74 bits: the element's 38 input bits and its 36 output bits. It has three
engines that share the tap register:

* **Capture** records the 74 bits once per clock, run-length coded: an *entry* is a vector
  and a repeat count. A trigger (immediate, the Nth frame start, a masked pattern, or
  software) divides the recording into a pre-trigger part, kept in a circular buffer of a
  programmable number of entries, and a post-trigger part of a programmable number of
  vectors. Capture stops when the memory is full.
* **Replay** expands the entries of the replay RAM into one vector every clock, with no gap
  for any run length, and drives the 38 input bits of an element from registers. It plays
  once, N times or until stopped.
* **Compare** checks the element's 36 outputs against the outputs recorded in the replayed
  entries, after a programmable alignment delay, under a per-bit don't-care mask: vector and
  mismatch counts and the first mismatch (vector index, expected, actual).

One instance can capture an element in a running network (``tap_*`` on the element's
pins, ``drv_*`` unused); another can replay into an element under test (``drv_*`` to its
inputs, its outputs to ``tap_data_out`` and ``tap_ack_to_input``) and, with ``CAP_LOOP``
set, record the element under test at the same time. Software reaches registers and both
memories through an APB3 slave.

.. table:: Parameters of ``ucs_trace``

   ============== ================ ========= ==============================================
   parameter      values           default   meaning
   ============== ================ ========= ==============================================
   ``CAP_DEPTH``  16 .. 65536,     1024      capture RAM entries
                  power of two
   ``RPL_DEPTH``  16 .. 65536,     1024      replay RAM entries
                  power of two
   ``REPEAT_W``   1 .. 22          22        width of an entry's repeat count
   ============== ================ ========= ==============================================

The memories are ``CAP_DEPTH`` and ``RPL_DEPTH`` words of ``74 + REPEAT_W`` bits (96 by
default). The layout flow maps each memory of more than 4,096 bits onto ASAP7
``fakeram7_256x32`` macros: three 32-bit columns by ``DEPTH / 256`` rows (rounded up), twelve
macros per memory at the default depth; smaller memories stay flops. ``CAP_AW`` and
``RPL_AW`` below are ``log2`` of the depths. The comparator's alignment delay is at most ``CMP_DELAY_MAX = 15`` cycles.

2. Pins
=======

Every output, the APB responses included, comes straight from a flop, except ``irq`` (an
AND-OR of two registers). Every tap input goes straight into the tap register.

.. table:: ``ucs_trace`` pins

   ========================= ===== ======= ============ ==========================================
   pin                       dir   width   reset value  meaning
   ========================= ===== ======= ============ ==========================================
   ``clk``                   in    1       --           the element's clock, rising edge
   ``rst_n``                 in    1       --           asynchronous assert, active low; released
                                                        synchronously to ``clk``
   ``psel``                  in    1       --           APB3 select
   ``penable``               in    1       --           APB3 enable
   ``pwrite``                in    1       --           APB3 write
   ``paddr``                 in    12      --           APB3 byte address
   ``pwdata``                in    32      --           APB3 write data
   ``prdata``                out   32      0            APB3 read data (0 except when a read
                                                        completes without error)
   ``pready``                out   1       0            APB3 ready; 0 outside an access phase
   ``pslverr``               out   1       0            APB3 error, valid when ``pready`` is high
   ``irq``                   out   1       0            ``|(STATUS & IRQ_EN)``, level
   ``tap_frame_start``       in    1       --           observed element input ``frame_start``
   ``tap_data_in``           in    32      --           observed element input ``data_in``
   ``tap_route_swap``        in    1       --           observed element input ``route_swap``
   ``tap_ack_from_output``   in    4       --           observed element input ``ack_from_output``
   ``tap_data_out``          in    32      --           observed element output ``data_out``
   ``tap_ack_to_input``      in    4       --           observed element output ``ack_to_input``
   ``drv_frame_start``       out   1       0            replayed ``frame_start``
   ``drv_data_in``           out   32      0            replayed ``data_in``
   ``drv_route_swap``        out   1       0            replayed ``route_swap``
   ``drv_ack_from_output``   out   4       0            replayed ``ack_from_output``
   ``drv_valid``             out   1       0            1 while ``drv_*`` carry a replayed vector
   ========================= ===== ======= ============ ==========================================

Conventions, as in the element specification: ``x(t)`` is the value of pin ``x`` at rising
edge ``t``; a register *loaded at edge t* holds its new value *in cycle t*, the period after
edge ``t``; an output driven by a register shows at edge ``t+1`` what the register loaded at
edge ``t``. Intervals are half open.

3. The vector and the entry
===========================

The tapped vector ``vector(t)`` is 74 bits wide:

.. table:: Vector bit order

   ========== ======================== ===========================================
   bits       field                    source at edge ``t``
   ========== ======================== ===========================================
   31:0       ``data_in[31:0]``        ``tap_data_in``, or ``drv_data_in`` (loop)
   63:32      ``data_out[31:0]``       ``tap_data_out``
   64         ``frame_start``          ``tap_frame_start``, or ``drv_frame_start``
   65         ``route_swap``           ``tap_route_swap``, or ``drv_route_swap``
   69:66      ``ack_from_output[3:0]`` ``tap_ack_from_output``, or
                                       ``drv_ack_from_output``
   73:70      ``ack_to_input[3:0]``    ``tap_ack_to_input``
   ========== ======================== ===========================================

The *input bits* are 31:0 and 69:64 (38 bits), the *output bits* 63:32 and 73:70 (36
bits). With ``CAP_CFG.LOOP = 1`` the input bits come from the block's own drive outputs at
the same edge, ``drv_*(t)``, instead of the ``tap_*`` input pins; the output bits always
come from the tap pins. The comparator's 36-bit output vector is ``{ack_to_input[3:0],
data_out[31:0]}`` (vector bits 73:70 and 63:32).

An *entry* is a vector and a repeat count ``REPEAT``: the vector held for ``REPEAT + 1``
consecutive clocks. A new entry starts when any of the 74 bits changes, when the open
entry has reached ``2^REPEAT_W`` vectors (its ``REPEAT`` is all ones: *saturated*; the next
entry may hold the same vector), and at the trigger vector (section 4).

.. table:: Memory word (96 bits at the default ``REPEAT_W = 22``), and its APB view

   ================== ============ =============================================
   word bits          APB word     content
   ================== ============ =============================================
   31:0               DATA0        vector 31:0, ``data_in``
   63:32              DATA1        vector 63:32, ``data_out``
   73:64              DATA2 9:0    vector 73:64: bit 0 ``frame_start``, bit 1
                                   ``route_swap``, bits 5:2 ``ack_from_output``,
                                   bits 9:6 ``ack_to_input``
   73+REPEAT_W:74     DATA2 31:10  ``REPEAT`` (bits above ``9 + REPEAT_W`` are 0)
   ================== ============ =============================================

*RAM bandwidth.* One entry is one memory word, and each engine makes at most one access per
clock: the capture coder emits at most one entry per vector (the entry that a new run
closes, or at the end the open entry, in place of a vector it does not record), and the
replay expander consumes at most one entry per vector. A one-port RAM doing one access per
clock therefore keeps up with runs of one back to back, the worst case. Replay hides the
RAM's read latency with a read-ahead buffer (section 5). The APB never shares a cycle with
an engine: an engine owns its memory while it runs, and an APB access to a memory its
engine owns is refused at once with PSLVERR (section 8), so the bus never waits for an
engine.

4. Capture
==========

Stream and trigger
------------------

A capture started by a ``CTRL.CAP_START`` write that completes at edge ``a`` records the
*stream* ``vector(a), vector(a+1), ...`` until it ends. The trigger is evaluated on stream
vectors while the capture is *armed* (before the trigger); ``CAP_CFG.KIND`` selects it:

.. table:: Trigger kinds

   ====== ============== ==========================================================
   KIND   name           trigger vector
   ====== ============== ==========================================================
   0      immediate      the first stream vector, ``vector(a)``
   1      Nth frame      the ``CAP_TRIG_N``-th stream vector whose ``frame_start`` bit
          start          (bit 64) is 1 (every high cycle counts, as frame start is
                         level sensitive in the element)
   2      pattern        the first stream vector ``v`` with
                         ``(v ^ CAP_PAT) & CAP_MASK == 0`` (74 bits; an all-zero mask
                         matches the first vector)
   3      software       only ``CTRL.CAP_TRIG``
   ====== ============== ==========================================================

A ``CTRL.CAP_TRIG`` write completing at edge ``w`` while the capture is armed triggers on
``vector(w)`` whatever the kind (it forces the trigger); otherwise it does nothing. A trigger
write in the same transfer as the start triggers on ``vector(a)``. The trigger vector is the
first stream vector on which the kind's condition or a forced trigger holds: a forced trigger
on ``vector(w)`` does nothing when the kind's condition already triggered on an earlier
vector.

Buffer
------

The capture RAM is one circular buffer of ``CAP_DEPTH`` entries; entries are written at
consecutive addresses, wrapping, from address 0 at the start.

* *Armed.* The coder keeps the most recent ``CAP_PRE`` complete entries (``CAP_PRE`` is at
  most ``CAP_DEPTH - 1``); older ones are overwritten. The entry that the trigger vector
  closes is the last pre-trigger entry.
* *Trigger.* The trigger vector always starts a new entry, the *trigger entry*, even when it
  equals the vector before it. ``CAP_TRIG_IDX`` is the number of pre-trigger entries kept:
  ``min(CAP_PRE, n)`` for ``n`` complete entries before the trigger. When ``n < CAP_PRE``
  every vector from ``vector(a)`` on was kept and the first kept entry starts at
  ``vector(a)``; otherwise the kept entries are the last ``CAP_PRE`` entries before the
  trigger and the vectors before them are lost.
* *Post-trigger.* ``CAP_POST`` vectors are recorded from the trigger vector on (the trigger
  vector counts as the first); ``CAP_POST = 0`` records until the memory is full or software
  stops.

The capture *ends* at the first of:

.. table:: End of a capture (``e`` is the edge of the last recorded vector)

   +-----------------------------------+------------------------------------+------------------------+
   | event                             | last recorded vector               | status set at ``e+3``  |
   +===================================+====================================+========================+
   | ``CAP_POST`` vectors recorded     | the ``CAP_POST``-th post-trigger   | ``CAP_DONE``           |
   |                                   | vector                             |                        |
   +-----------------------------------+------------------------------------+------------------------+
   | memory full: after the trigger,   | the last vector of the             | ``CAP_DONE``,          |
   | a new entry starts while          | ``CAP_DEPTH``-th entry; the vector | ``CAP_FULL``           |
   | ``CAP_DEPTH - 1`` entries are     | that started the next entry is     |                        |
   | kept, so the entry it closes      | not recorded                       |                        |
   | fills the memory                  |                                    |                        |
   +-----------------------------------+------------------------------------+------------------------+
   | ``CTRL.CAP_STOP`` completing at   | ``vector(w-1)``                    | ``CAP_DONE``           |
   | edge ``w`` (armed or post)        |                                    |                        |
   +-----------------------------------+------------------------------------+------------------------+

When two rows apply to the same vector, the stop comes first, then the post-trigger end,
then full: a capture whose last entry fills the memory exactly at its normal end or at a
stop is not full. A stop on ``vector(w)`` also wins over a trigger on it.

At the end the open entry is closed and stored. A stop while armed ends the capture
without a trigger: the memory keeps the last ``min(CAP_PRE, n)`` of its ``n`` entries,
including the one the stop closed, and ``CAP_TRIGGERED`` stays 0. ``CAP_FULL`` is set only
when vectors were lost.

Readout: after ``CAP_DONE``, the kept entries in recording order are at addresses
``(CAP_START + k) mod CAP_DEPTH`` for ``k = 0 .. CAP_COUNT - 1``; the trigger entry is
``k = CAP_TRIG_IDX`` (when ``CAP_TRIGGERED``). ``CAP_START``, ``CAP_COUNT`` and
``CAP_TRIG_IDX`` are defined once the capture has ended (``STATE.CAP_MEM_BUSY = 0``); while
it runs they move. After an untriggered capture ``CAP_TRIG_IDX`` reads 0 (the start clears it,
only a trigger loads it).

Capture timing
--------------

.. table:: Capture pipeline for ``vector(t)``

   ========= ==========================================================================
   cycle     what happens
   ========= ==========================================================================
   ``t``     S1, tap register: ``vector(t)``; change flag (``vector(t) != vector(t-1)``),
             pattern match, and the command tags (start, stop, software trigger of a
             write completing at edge ``t``) are computed and registered
   ``t+1``   S2, coder: trigger decision, run-length decision, buffer pointers, end
             decision; an entry closed here is registered for the RAM
   ``t+2``   W, the RAM write enable, address and word are registers; written at edge
             ``t+3``
   ========= ==========================================================================

* ``CAP_TRIGGERED`` is set at edge ``g+2``, ``g`` the edge of the trigger vector.
* At the end (edge ``e`` of the last recorded vector, per the table above), the capture is
  idle and ``CAP_DONE`` (and ``CAP_FULL``) are set at edge ``e+3``; the last entry is written
  at edge ``e+4``. The capture owns its memory from cycle ``a+1`` until cycle ``e+3``
  inclusive: an APB memory access to it whose access cycle 1 falls in these cycles is
  refused, one whose access cycle 1 is ``e+4`` or later is served (section 8).
* ``STATE.CAP_ARMED`` is 1 in cycles ``a+1 .. g+1`` (``a+1 .. e+2`` when the capture ends
  untriggered), ``STATE.CAP_POST`` in cycles ``g+2 .. e+2``, ``STATE.CAP_MEM_BUSY`` in cycles
  ``a+1 .. e+3``.
* Memory words outside the kept entries hold whatever was last written to them (overwritten
  pre-trigger entries, say); they are not part of the result.
* With ``CAP_CFG.LOOP = 1`` and ``CAP_START`` and ``RPL_START`` in one write, stream vector
  ``5 + k`` of the capture is replay vector ``k`` (section 5).

5. Replay
=========

The *replay stream* is the expansion of entries ``0 .. RPL_LEN - 1`` of the replay RAM
(entry ``i`` gives ``REPEAT_i + 1`` copies of its vector), repeated ``RPL_LOOPS`` times
(``RPL_CFG.CONT = 0``) or until stopped (``CONT = 1``). Play once is ``RPL_LOOPS = 1``, the
reset value. Loops follow each other with no gap: the first vector of a loop comes on the
edge after the last vector of the loop before.

A ``CTRL.RPL_START`` write completing at edge ``a`` drives stream vector ``k`` at edge
``a + 5 + k``: ``drv_*(a+5+k)`` are its input bits and ``drv_valid(a+5+k) = 1``, every edge
with no gap until the stream ends. The drive outputs are 0 and ``drv_valid`` 0 at every
other edge: after reset, from the start until ``a+4``, and after the stream. Zero is the
element's quiet input: no frame start, no active bit, negative acknowledgements.

* *Normal end.* With the last stream vector at edge ``e``, ``drv_*(e+1) = 0``.
* *Stop.* A ``CTRL.RPL_STOP`` write completing at edge ``w`` cuts the stream after the vector
  at edge ``w+1``: ``drv_*`` are 0 from edge ``w+2`` (a stop before ``a+5`` drives no vector
  at all).

Let ``E`` be ``e+1`` at a normal end and ``w+2`` at a stop (whether or not a vector was
driven). The replay owns its RAM from cycle ``a+1`` until cycle ``E-2`` inclusive and
releases it in cycle ``E-1``: an APB memory access to it whose access cycle 1 falls in
``a+1 .. E-2`` is refused, one from ``E-1`` on is served (section 8). ``RPL_DONE`` is set at
edge ``E + D + 2`` (``D`` = ``CMP_DELAY``), after the comparator has counted the last
vector, whether or not compare is enabled; the replay is *busy* (``STATE.RPL_BUSY``) in
cycles ``a+1 .. E+D+1``, and ``STATE.RPL_RUN`` is 1 in cycles ``a+1 .. E-2``.

Read-ahead
----------

::

   replay RAM --(read latency 1)--> 4-entry FIFO --> expander: drive reg, expected reg,
      ^ read pointer, loop count                     repeat down-counter
      +---- issue a read when entries held + reads in flight < 4

A read issued in cycle ``c`` is in the FIFO in cycle ``c+2``; the expander takes the FIFO
head in the cycle its current vector shows its last repeat, and the drive register shows
the new vector one edge later. With runs of one the expander takes one entry per cycle and
the prefetcher issues one read per cycle, keeping two or three entries held or in flight,
so the head is always there when needed; longer runs only let the FIFO fill. Three entries
suffice; the FIFO has four. The read pointer wraps from ``RPL_LEN - 1`` to 0 at a loop
boundary in the same cycle, so loops add no gap either.

6. Compare
==========

For stream vector ``k`` at edge ``d = a + 5 + k``, the *expected* outputs are the output bits
of the replayed entry's vector; the *actual* outputs are the tap output bits at edge
``d + D``, ``D = CMP_DELAY`` (0 .. 15). ``D = 0`` fits an element whose pins connect straight
to the block, as in a capture (the tap samples inputs and outputs at the same edge); each
register stage between the block and the element under test adds one.

With ``RPL_CFG.CMP_EN = 1`` at the start, vector ``k`` is compared when ``k >= CMP_SKIP``:

* it is a mismatch when ``(expected ^ actual) & ~CMP_MASK`` is non-zero (36 bits; a mask bit
  of 1 is "don't care");
* ``CMP_VECTORS`` counts compared vectors and ``CMP_MISMATCHES`` mismatching ones (both 32-bit,
  saturating, cleared by any write);
* on a mismatch while ``STATUS.CMP_MISMATCH`` is 0, or at the edge of a write that clears it,
  the *first mismatch record* loads ``k`` into ``CMP_FIRST_IDX`` and the expected and actual
  36 bits into ``CMP_FIRST_EXP0/1`` and ``CMP_FIRST_ACT0/1``, and ``CMP_MISMATCH`` is set.

Counts and the record for vector ``k`` change at edge ``d + D + 3``. Every driven vector is
compared, the vectors driven before a stop included. ``k`` counts from 0 at
each replay start, across loops, and saturates at ``2^32 - 1``; ``CMP_SKIP`` leaves out the
first vectors (the element under test settling after its reset, say). Counters are not
cleared by a start: software clears them. A write that clears a counter at the edge where it
would count wins.

``CMP_SKIP``, ``CMP_MASK`` and ``CMP_DELAY`` cannot change while the replay is busy (section
9), so every vector of one run is compared under one setting.

7. Plain text trace format
==========================

One line per entry; fields separated by spaces or tabs; ``#`` starts a comment to the end of
the line; blank lines are ignored.

::

   # run frame_start data_in  route_swap ack_from_output data_out ack_to_input
   3     1           00000000 0          f               00000000 0
   1     0           0000000d 0          f               00000000 0
   60    0           5a5a5a5a 0          f               00000000 0

.. table:: Fields of a text line

   ===================== ============================================================
   field                 syntax
   ===================== ============================================================
   run                   decimal, 1 or more: the number of clocks the vector lasts
                         (``REPEAT + 1``)
   ``frame_start``       ``0`` or ``1``
   ``data_in``           8 hexadecimal digits, ``data_in[31:24]`` first
   ``route_swap``        ``0`` or ``1``
   ``ack_from_output``   1 hexadecimal digit, bit 3 .. bit 0
   ``data_out``          8 hexadecimal digits
   ``ack_to_input``      1 hexadecimal digit
   ===================== ============================================================

Hexadecimal digits are upper or lower case. A run longer than ``2^REPEAT_W`` becomes several
entries, all but the last saturated; a run of at most ``2^REPEAT_W`` is one entry. Converting
a memory image to text gives one line per entry, so image to text to image is the identity.

*Memory image*: one entry per line, in address order, as 24 hexadecimal digits, the 96-bit
word ``{DATA2, DATA1, DATA0}`` (``$readmemh`` format; bits above ``73 + REPEAT_W`` are 0). A
capture image is written in readout order, from ``CAP_START``.

8. Registers
============

All registers are 32 bits at word addresses; bits not listed read 0 and ignore writes. "RW"
registers read what was written (masked to their fields). Access codes: RO read only (a
write returns PSLVERR), W1C write 1 to clear, W1 write-only command (reads 0), CLR a counter
that any write clears, MEM a window on the memories (below; refused with PSLVERR while its
engine owns the selected memory).

.. table:: Register map

   ======= ===================== ====== =========== ============================================
   offset  name                  access reset       fields
   ======= ===================== ====== =========== ============================================
   0x000   ``ID``                RO     0x1C060100  31:16 block code 0x1C06, 15:8 major 1, 7:0
                                                    minor 0
   0x004   ``CTRL``              W1     0           0 ``CAP_START``, 1 ``CAP_STOP``, 2
                                                    ``CAP_TRIG``, 4 ``RPL_START``, 5
                                                    ``RPL_STOP``
   0x008   ``STATUS``            W1C    0           0 ``CAP_TRIGGERED``, 1 ``CAP_DONE``, 2
                                                    ``CAP_FULL``, 3 ``RPL_DONE``, 4
                                                    ``CMP_MISMATCH``, 5 ``ERR_BUSY``, 6
                                                    ``ERR_LEN``, 7 ``ERR_ZERO``
   0x00C   ``IRQ_EN``            RW     0           7:0, one per ``STATUS`` bit
   0x010   ``STATE``             RO     0           0 ``CAP_ARMED``, 1 ``CAP_POST``, 2
                                                    ``CAP_MEM_BUSY``, 4 ``RPL_RUN`` (owns the
                                                    replay RAM), 5 ``RPL_BUSY``
   0x014   ``PARAMS``            RO     see fields  4:0 ``CAP_AW``, 12:8 ``RPL_AW``, 20:16
                                                    ``REPEAT_W``, 27:24 ``CMP_DELAY_MAX`` (15)
   0x020   ``CAP_CFG``           RW*    0           1:0 ``KIND``, 4 ``LOOP``
   0x024   ``CAP_PRE``           RW*    0           ``CAP_AW``-1:0 pre-trigger entries
   0x028   ``CAP_POST``          RW*    0           31:0 post-trigger vectors, 0 = no limit
   0x02C   ``CAP_TRIG_N``        RW*    1           31:0 frame start count (kind 1)
   0x030   ``CAP_PAT0``          RW*    0           31:0 pattern, vector 31:0
   0x034   ``CAP_PAT1``          RW*    0           31:0 pattern, vector 63:32
   0x038   ``CAP_PAT2``          RW*    0           9:0 pattern, vector 73:64
   0x03C   ``CAP_MASK0``         RW*    0           31:0 mask (1 = compare), vector 31:0
   0x040   ``CAP_MASK1``         RW*    0           31:0 mask, vector 63:32
   0x044   ``CAP_MASK2``         RW*    0           9:0 mask, vector 73:64
   0x048   ``CAP_START``         RO     0           ``CAP_AW``-1:0 address of the first kept entry
   0x04C   ``CAP_COUNT``         RO     0           ``CAP_AW``:0 kept entries
   0x050   ``CAP_TRIG_IDX``      RO     0           ``CAP_AW``-1:0 readout index of the trigger
                                                    entry
   0x060   ``RPL_CFG``           RW+    0           0 ``CONT``, 4 ``CMP_EN``
   0x064   ``RPL_LEN``           RW+    0           ``RPL_AW``:0 entries per loop
   0x068   ``RPL_LOOPS``         RW+    1           31:0 loops when ``CONT = 0``
   0x080   ``CMP_DELAY``         RW+    0           3:0 alignment delay ``D``
   0x084   ``CMP_SKIP``          RW+    0           31:0 vectors not compared at the start
   0x088   ``CMP_MASK0``         RW+    0           31:0 don't care, ``data_out``
   0x08C   ``CMP_MASK1``         RW+    0           3:0 don't care, ``ack_to_input``
   0x090   ``CMP_VECTORS``       CLR    0           31:0 compared vectors
   0x094   ``CMP_MISMATCHES``    CLR    0           31:0 mismatching vectors
   0x098   ``CMP_FIRST_IDX``     RO     0           31:0 stream index of the first mismatch
   0x09C   ``CMP_FIRST_EXP0``    RO     0           31:0 expected ``data_out``
   0x0A0   ``CMP_FIRST_EXP1``    RO     0           3:0 expected ``ack_to_input``
   0x0A4   ``CMP_FIRST_ACT0``    RO     0           31:0 actual ``data_out``
   0x0A8   ``CMP_FIRST_ACT1``    RO     0           3:0 actual ``ack_to_input``
   0x0C0   ``MEM_ADDR``          RW     0           31 ``SEL`` (0 replay RAM, 1 capture RAM),
                                                    ``MEM_AW``-1:0 entry address
   0x0C4   ``MEM_DATA0``         MEM    0           memory word 31:0 (section 3)
   0x0C8   ``MEM_DATA1``         MEM    0           memory word 63:32
   0x0CC   ``MEM_DATA2``         MEM    0           memory word 95:64
   ======= ===================== ====== =========== ============================================

RW* is read-write while the capture does not own its memory (``STATE.CAP_MEM_BUSY = 0``), RW+
read-write while the replay is not busy (``STATE.RPL_BUSY = 0``); a write at any other time
returns PSLVERR and changes nothing. ``MEM_AW`` is the larger of ``CAP_AW`` and ``RPL_AW``; a
memory with the smaller depth uses the address modulo its depth. ``PARAMS`` reads
``CAP_AW``, ``RPL_AW`` and ``REPEAT_W`` of the instance.

*Commands.* A ``CTRL`` write completing at edge ``w`` acts on the state in cycle ``w``, each
bit on its own; the error bits it sets are set at edge ``w+1``. ``CAP_START`` starts an idle capture (``STATE.CAP_ARMED``,
``CAP_POST`` and ``CAP_MEM_BUSY`` all 0), ``CAP_STOP`` stops a capture that is armed or
post-trigger, ``CAP_TRIG`` forces the trigger of an armed capture, ``RPL_START`` starts a
replay that is not busy, ``RPL_STOP`` stops a running replay. A start clears ``CAP_START``,
``CAP_COUNT`` and ``CAP_TRIG_IDX`` (capture) and the comparator's stream index (replay); it
clears no ``STATUS`` bit and no counter.

*Status.* A ``STATUS`` bit set by an event at an edge stays 1 until a write of 1 to it; a
set and a clear at the same edge leave it 1. ``irq`` is high whenever ``STATUS & IRQ_EN`` is
non-zero.

Indirect memory access
----------------------

``MEM_ADDR.SEL`` selects a memory and the address field an entry. A write of ``MEM_DATA0``
or ``MEM_DATA1`` only loads a staging register (readable as written only through the
memory; never refused, whoever owns the memory). A write of ``MEM_DATA2`` writes the entry
``{pwdata, MEM_DATA1 staged, MEM_DATA0 staged}`` to the selected memory at the address, then
the address increments (modulo ``2^MEM_AW``). A read of ``MEM_DATAn`` reads the entry at the
address and returns word ``n``; a read of ``MEM_DATA2`` then increments the address. So a
memory is written or read entry by entry with DATA0, DATA1, DATA2 in turn.

.. table:: APB timing (access cycle 1 is the first cycle with ``psel`` and ``penable`` high)

   ================================= ============ ========== ====================================
   transfer                          selected     ``pready`` response
                                     memory in    high in
                                     access       access
                                     cycle 1      cycle
   ================================= ============ ========== ====================================
   any register except ``MEM_DATAn`` --           2          OKAY, or PSLVERR as listed below
   ``MEM_DATAn`` write of DATA0/1    --           2          OKAY, the word staged
   ``MEM_DATAn`` read, DATA2 write   owned        2          PSLVERR, ``prdata`` 0, no effect
   ``MEM_DATAn`` read, DATA2 write   free         4          OKAY; the RAM is read or written at
                                                             the end of access cycle 2
   ================================= ============ ========== ====================================

*Owned* is decided once, in access cycle 1, from the memory that ``MEM_ADDR.SEL`` selects:
the capture RAM is owned when ``STATE.CAP_MEM_BUSY`` is 1 in that cycle, the replay RAM when
``STATE.RPL_RUN`` is 1 (sections 4 and 5 give the cycles). A refused transfer has no effect:
no RAM access, no address increment, the staged DATA0 and DATA1 words kept. The slave never
waits for an engine, so every transfer completes in access cycle 2 or 4. An engine cannot
start during a served memory transfer: only a ``CTRL`` write starts one, and the bus is busy
with the transfer.

A write takes effect at the edge that completes the transfer (``pready`` high), except the
RAM write of a served DATA2 transfer, at the end of access cycle 2; the address increments at
the completing edge. PSLVERR and the PRDATA value are decided in the cycle before ``pready``
rises (access cycle 1, or access cycle 3 for a served memory transfer): a read returns the
registers as they are in that cycle.

Software reads ``STATE`` before it reaches a memory, or waits for ``CAP_DONE`` or
``RPL_DONE``: a capture that waits for its trigger, or a replay with ``CONT = 1``, keeps its
memory until it is stopped. An access refused with PSLVERR changed nothing and can be
repeated once the engine has ended or has been stopped; a stray access costs one refused
transfer and never holds the bus. This is where the block departs from the companion
blocks' rule of holding PREADY low while a memory port is busy: that rule is for a port
busy for a bounded number of cycles, while an engine owns its memory for as long as it
runs, which a waiting bus could never end (the stop is itself an APB write). The served
transfer's fixed four cycles are the bounded wait of that rule.

PSLVERR (with no effect) answers: an address that is not in the map or not word aligned, a
write to an RO register, a write to an RW* or RW+ register outside its window, and a
``MEM_DATAn`` read or ``MEM_DATA2`` write while the selected memory is owned by its engine.

9. Misuse
=========

.. table:: Response to misuse

   +------------------------------------------+-------------------------------------------------+
   | misuse                                   | response                                        |
   +==========================================+=================================================+
   | ``CAP_START`` while the capture owns its | ``STATUS.ERR_BUSY``; the running capture goes   |
   | memory                                   | on                                              |
   +------------------------------------------+-------------------------------------------------+
   | ``RPL_START`` while the replay is busy   | ``STATUS.ERR_BUSY``; the running replay goes on |
   +------------------------------------------+-------------------------------------------------+
   | ``RPL_START`` with ``RPL_LEN = 0`` (an   | ``STATUS.ERR_LEN``, nothing starts              |
   | empty memory) or above ``RPL_DEPTH``     |                                                 |
   +------------------------------------------+-------------------------------------------------+
   | ``RPL_START`` with ``CONT = 0`` and      | ``STATUS.ERR_ZERO``, nothing starts             |
   | ``RPL_LOOPS = 0``                        |                                                 |
   +------------------------------------------+-------------------------------------------------+
   | ``CAP_START`` with ``KIND = 1`` and      | ``STATUS.ERR_ZERO``, nothing starts             |
   | ``CAP_TRIG_N = 0``                       |                                                 |
   +------------------------------------------+-------------------------------------------------+
   | ``CAP_STOP`` or ``CAP_TRIG`` with no     | ignored                                         |
   | capture running; ``CAP_TRIG`` after the  |                                                 |
   | trigger; ``RPL_STOP`` with no replay     |                                                 |
   | running                                  |                                                 |
   +------------------------------------------+-------------------------------------------------+
   | configuration write while its engine     | PSLVERR, register unchanged                     |
   | runs                                     |                                                 |
   +------------------------------------------+-------------------------------------------------+
   | ``MEM_DATAn`` read or ``MEM_DATA2``      | PSLVERR in access cycle 2, no effect (section   |
   | write while its engine owns the memory   | 8); the engine goes on                          |
   +------------------------------------------+-------------------------------------------------+

A replay start that fails both length checks sets ``ERR_LEN`` and ``ERR_ZERO``. Replaying
memory that was never written drives whatever the RAM holds: the block keeps no valid bits.

10. Reset
=========

``rst_n`` low clears all control state asynchronously: every register of section 8 to its
reset value, both engines idle, ``drv_*`` and ``drv_valid`` 0, ``irq`` 0, the APB slave
ready for a new transfer with ``pready``, ``pslverr`` and ``prdata`` 0. The RAM contents,
the tap register, the coder's open vector, the read-ahead FIFO's words and the comparator's
delay line data are pure data and are not reset; no output depends on them until an engine
has written them. It may be asserted at any time, with no minimum low time in clock cycles:
every control flop clears asynchronously, so a pulse that falls and rises between two edges
resets the block as fully as a long one, and an APB transfer in progress is abandoned (the
master is reset with the block).

11. Microarchitecture
=====================

.. table:: Units

   ================= ==========================================================================
   unit              function
   ================= ==========================================================================
   ``ucs_trc_tap``   tap register S1 with the loop select; change flag against the vector before
   ``ucs_trc_trig``  pattern match (S1), trigger decision (S2): immediate, Nth frame start with
                     its down-counter, pattern, software
   ``ucs_trc_cap``   S2 coder (run-length, saturation, end), circular-buffer pointers and counts,
                     post-trigger counter, W register stage to the capture RAM
   ``ucs_trc_rpl``   prefetcher, four-entry FIFO, expander, drive and expected registers
   ``ucs_trc_cmp``   alignment delay line, mask, counters and first-mismatch record
   ``ucs_trc_apb``   APB3 slave, register file, commands, status and ``irq``, indirect memory
                     access
   ``ucs_trace``     the two ``ucs_lib_ram_sp`` memories and their port select, wiring
   ================= ==========================================================================

Stages hold one 32-bit add or compare, or a 74-bit equality or masked match, each; the
74-bit comparisons are made in S1 and registered, so the coder's decision in S2 works on
one-bit flags.

12. Verification plan
=====================

.. table:: What is checked, and by which make target

   +-------------------------------------------------------------+----------------------+
   | check                                                       | target               |
   +=============================================================+======================+
   | every pin and register read equals the reference model on   | ``make test-trace``  |
   | every cycle, zero mismatches                                |                      |
   +-------------------------------------------------------------+----------------------+
   | capture and replay at one vector per clock for every run    | ``make test-trace``  |
   | length, runs of one back to back, loops with no gap         |                      |
   +-------------------------------------------------------------+----------------------+
   | a capture of a running ``ucs_element`` replayed into a      | ``make test-trace``  |
   | second element compares with zero mismatches; a different   |                      |
   | variant (on a copy) shows mismatches                        |                      |
   +-------------------------------------------------------------+----------------------+
   | bound checkers: APB protocol, one RAM access per cycle,     | ``make test-trace``  |
   | no APB access to an owned memory, an access to an owned     |                      |
   | memory refused in access cycle 2, every transfer done by    |                      |
   | access cycle 4, no replay gap, FIFO never over- or          |                      |
   | underflows                                                  |                      |
   +-------------------------------------------------------------+----------------------+
   | no latch, loop, undriven or multiply driven net             | ``make elab``        |
   +-------------------------------------------------------------+----------------------+
   | Verilator -Wall, slang, Verible format                      | ``make lint``        |
   +-------------------------------------------------------------+----------------------+
   | 500 MHz on ASAP7 at the slow corner, with the RAM macros    | ``make synth-trace`` |
   +-------------------------------------------------------------+----------------------+
