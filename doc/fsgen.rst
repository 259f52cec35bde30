======================================================
ucalegon-switch: frame start generator (``ucs_fsgen``)
======================================================

:Scope: ``ucs_fsgen``, the frame start generator of a rebuilt fabric and its port
        controllers, with per-link skew measurement.
:Reference: P. Curzon, the Fairisle switching element verification case study, sections
            "The Fairisle switch" and "The 4 by 4 fabric"; the element's specification
            (ucalegon-switch: switching element and fabric), sections "Frame timing",
            "Bad input" and "The 16x16 fabric".

.. contents::
   :local:
   :depth: 1

1. Overview
===========

The fsgen drives the ``frame_start`` of a fabric (or of a single element) and of the port
controllers that feed it, and tells the bring-up team, link by link, whether the routing
bytes arrive together, as the element requires: the element decides from the active bits
at its first active edge ``ta``, and an input whose active bit rises later makes no request
(element specification, "Bad input").

* A frame timer emits one frame start every ``FRAME_LEN`` cycles, started and stopped by
  software, and counts frames.
* ``NUM_OUTPUTS`` frame start outputs, each delayed by its own tap of 0 to 15 cycles to
  compensate cable and board skew. A tap takes effect at a frame boundary.
* Three bring-up test modes, each a deliberate bad input of the element: a single frame on
  command, the frame start held high for ``N`` cycles, and an extra frame start ``N``
  cycles after the element's first active edge (a decision-window cut).
* ``NUM_LINKS`` monitored byte-wide links (taps on the links into the fabric). In every
  frame the fsgen records, per link, the offset of the first active bit from the frame
  start, and forms per frame the earliest and latest arrival and the skew, and per link the
  last, minimum and maximum offset, a count of frames with an arrival and two sticky
  errors (too far from the earliest link; outside the expected offset). Every frame is
  measured; there are no dead frames.
* An AMBA APB3 register file and one level interrupt.

::

                 +------------------------------- ucs_fsgen ---------------------------------+
  APB3 --------->| ucs_fsg_regs: registers, status, irq, counters, read mux   <------------+  |---> irq
                 |      | control, frame settings                             results     |  |
                 |      v                                                                 |  |
                 | ucs_fsg_timer --pos--> ucs_fsg_testseq --waveform--> ucs_fsg_outstage -----|---> frame_start_out
                 |      | (frame grid, counter, settings per frame)          (taps)       |  |
                 |      +--measurement strobes--+                                         |  |
                 |                              v                                         |  |
  link_data ---->| ucs_fsg_arrival x NUM_LINKS --> ucs_fsg_skew --> ucs_fsg_lstat x NUM_LINKS +  |
                 +----------------------------------------------------------------------------+

.. table:: Parameters of ``ucs_fsgen``

   ================= ========= ========= ==================================================
   parameter         values    default   meaning
   ================= ========= ========= ==================================================
   ``NUM_OUTPUTS``   1 .. 8    4         frame start outputs (two boards and the
                                         port-controller groups)
   ``NUM_LINKS``     1 .. 32   16        monitored links (the 16 fabric input links)
   ================= ========= ========= ==================================================

A parameter outside its range stops elaboration.

2. Pins
=======

Link ``k`` of a byte bus occupies bits ``8k+7 : 8k``; output ``k`` of a one-bit bus is bit
``k``. Every output is driven straight from a flop and every input goes straight into a
flop, so all ports can carry external input and output delays.

.. table:: ``ucs_fsgen`` pins

   ===================== ===== ================ ============= ======================================
   pin                   dir   width            reset value   meaning
   ===================== ===== ================ ============= ======================================
   ``clk``               in    1                --            the switch clock, rising edge
   ``rst_n``             in    1                --            asynchronous assert, active low;
                                                              released synchronously by the
                                                              integrator
   ``frame_start_out``   out   NUM_OUTPUTS      0             frame start output ``k``, active high
   ``link_data``         in    8 x NUM_LINKS    --            monitored link ``k``; bit ``8k`` is
                                                              its active bit
   ``psel``              in    1                --            APB3 select
   ``penable``           in    1                --            APB3 enable (access phase)
   ``pwrite``            in    1                --            APB3 direction, 1 = write
   ``paddr``             in    12               --            APB3 byte address
   ``pwdata``            in    32               --            APB3 write data
   ``prdata``            out   32               0             APB3 read data
   ``pready``            out   1                0             APB3 ready
   ``pslverr``           out   1                0             APB3 error response
   ``irq``               out   1                0             level interrupt:
                                                              ``STATUS & IRQ_EN`` non-zero
   ===================== ===== ================ ============= ======================================

3. Timing conventions
=====================

* Every pin is sampled at rising edges of ``clk``; ``x(t)`` is the value of pin ``x`` at
  edge ``t``, inputs and outputs alike.
* ``R(c)`` is the content of register ``R`` in cycle ``c``, the clock period that follows
  edge ``c``: a register written "at edge ``w``" holds the new value from ``R(w)`` on.
* Intervals are half open: ``[a, b)`` is ``a <= t < b``.
* Frames are numbered ``n``; frame ``n`` has a start edge ``t0(n)``, a length ``L(n)``
  (its ``FRAME_LEN``), and positions ``p = t - t0(n)`` for ``0 <= p < L(n)``.
  ``t0(n)`` is the edge at which an output with tap 0 carries the frame start: the
  *generated frame start*. Every measurement counts from it, before any tap.

4. Register access timing
=========================

The APB3 slave answers every transfer with exactly one wait state: a transfer whose setup
edge is ``s`` (``psel(s) = 1``, ``penable(s) = 0``) has ``pready(s+1) = 0`` and
``pready(s+2) = 1``, and completes at edge ``w = s+2``. ``pslverr(w)`` is its response.
``pready`` is 0 at every other edge. ``prdata`` and ``pslverr`` are defined only at the
completion edge ``w`` (``prdata`` of a read); at other edges they hold the last response
and carry no meaning. A write answered with ``PSLVERR`` has no effect at all.

* A write completing at edge ``w`` takes effect at edge ``w``: the register holds the new
  value from ``R(w)`` on, and a command bit acts in cycle ``w``.
* A read completing at edge ``w`` returns the registers' contents in cycle ``w-2``,
  ``R(w-2)`` (the read data is registered one cycle before it is presented). Reads have no
  side effects.
* ``irq(t) = |(STATUS(t-2) & IRQ_EN(t-2))``: the same two-edge delay as a read.
* When a write and a hardware update hit one register at the same edge, the write applies
  first and the update then applies to the written value: a counter cleared at the edge of
  an increment holds 1, a status bit written 1 at the edge it is set stays 1, link
  statistics cleared at the edge of a commit hold that frame's values alone.

5. Frame timer
==============

Frame grid
----------

Every setting that shapes a frame is sampled once, from the registers' contents in cycle
``t0(n) - 4``: ``FRAME_LEN``, the taps, ``HOLD_EN``, ``HOLD_LEN``, ``CUT_EN``, ``CUT_N``,
``LAUNCH``, ``ELEM_FS_DELAY``, ``EXPECT``, ``SKEW_TOL`` and ``EXPECT_TOL``. A write
completing at edge ``w`` therefore applies to every frame with ``t0 >= w + 4`` and to no
earlier one; a frame in progress never changes. Register reads return the programmed
value at once.

The timer is *busy* in cycle ``c`` when some frame ``n`` has
``t0(n) - 3 <= c <= t0(n) + L(n) - 4``, and *idle* otherwise. ``CTRL.BUSY`` reads this.

* **Start.** In an idle cycle ``c`` with ``ENABLE(c) = 1``, or with a ``SINGLE`` command
  acting in cycle ``c``, a frame starts: ``t0 = c + 4``. Writing ``ENABLE = 1`` at edge ``w``
  while idle therefore gives the first frame start at ``t0 = w + 4``.
* **Run.** Frame ``n+1`` follows frame ``n`` back to back, ``t0(n+1) = t0(n) + L(n)``, if
  ``ENABLE(t0(n) + L(n) - 4) = 1``.
* **Stop.** Otherwise frame ``n`` is the last: it runs to its end and is measured, and the
  timer is idle from cycle ``t0(n) + L(n) - 3``. Clearing ``ENABLE`` never cuts a frame.
* **Single frame.** ``CTRL.SINGLE = 1`` written at edge ``w`` while the timer is idle in
  cycle ``w`` starts one frame (``t0 = w + 4``); it is followed by another only if
  ``ENABLE`` is 1 at that frame's decision cycle, as above. Written while the timer is busy
  in cycle ``w`` it is ignored and sets ``STATUS.SINGLE_ERR`` at edge ``w+1``.

Frame length
------------

``FRAME_LEN`` is the number of cycles from one frame start to the next, 57 to 65,535,
reset 64. The minimum is one fabric cell: a port controller or traffic generator sends
the routing byte and 56 more bytes (two pad bytes, a tag, the header, the payload and a
CRC byte) from ``ta = ts + 1`` at the element, and the element
delivers bytes up to its ``te``, so ``te - ta = L - 1 >= 56``. It also keeps every frame
longer than the largest tap (15) and than the measurement pipeline (8 cycles), so that a
frame's pulses and results never overtake the next frame's. A write of a value below 57
(zero included; bits 31:16 are ignored) is refused: ``FRAME_LEN`` keeps its value and
``STATUS.LEN_ERR`` is set at the write's edge ``w``.

Frame counter
-------------

``FRAME_COUNT`` counts frame starts, saturating at 0xFFFFFFFF, incremented at edge
``t0(n) + 1`` (a read completing at ``w`` counts the frames with ``t0 <= w - 3``). The
frame's *number* is the counter's value after that increment; it travels with the frame
and is reported with its results (``RES_FRAME``).

6. Frame start outputs and test modes
=====================================

The generated waveform of frame ``n`` is a set of positions ``p`` at which the frame start
is high (tap-0 time ``t0(n) + p``):

.. table:: Positions of frame ``n``'s generated frame start

   ============================ ============================================================
   source                       positions ``p``
   ============================ ============================================================
   frame start                  ``p = 0``
   held high (``HOLD_EN = 1``)  ``0 <= p < min(max(HOLD_LEN, 1), L)``: ``HOLD_LEN`` 0 and 1
                                give a normal one-cycle pulse; ``HOLD_LEN >= L`` keeps the
                                output high for the whole frame
   extra frame start            ``p = C``, ``C = LAUNCH - ELEM_FS_DELAY + CUT_N``: three
                                unsigned fields, ``C`` in full precision, -15 .. 510,
   (``CUT_EN = 1``)             only if ``1 <= C <= L - 1``; otherwise no extra pulse and
                                ``STATUS.CUT_ERR`` is set at edge ``t0(n) - 2``
   ============================ ============================================================

Output ``k`` carries every frame's positions delayed by that frame's tap ``d(n, k)``
(``TAPS`` field ``k``):

    ``frame_start_out[k](t) = 1`` if and only if ``t = t0(n) + p + d(n, k)`` for some frame
    ``n`` and generated position ``p`` of frame ``n``.

Each pulse keeps the tap of the frame it belongs to: a tap change never moves, drops or
duplicates a pulse that is already on its way. When the taps of consecutive frames differ,
the late pulses of a held-high frame can meet the next frame's pulse; the output is then
high at every edge where either is.

The launch point. The fabric's transmitters (port controllers, traffic generator) count
from the frame start they receive and send the routing byte ``LAUNCH`` cycles after it (6
for the fabric, 1 for the 4x4 element), and the element's delayed
frame start is its ``frame_start`` ``ELEM_FS_DELAY`` cycles late (5 for the fabric's front
elements, 0 for the original element). Its first active edge ``ta`` thus lies at position
``LAUNCH - ELEM_FS_DELAY`` in the fsgen's own time (1 in both deployments), and an extra
frame start at position ``C`` reaches the element's frame logic at ``ta + CUT_N``.
``CUT_N = 1`` or 2 cuts the decision window (element specification, "Bad input"); larger
values cut the frame later. The fabric's back elements see the same frame start three
cycles after the front and the routing byte three cycles later, so one extra pulse cuts
both rows at the same offset from their ``ta``. This assumes the element and its
transmitters take their frame start from outputs with equal taps.

Held high. The element starts a new, inactive frame at every high edge; the frame whose
start is the last high edge is normal (element specification, "Bad input"). The fsgen's
own frame grid, measurement and counter keep the frame timer's ``t0``.

Test modes while stopped. The test-mode bits are settings like any other: while the timer
is idle nothing is emitted, and the modes apply to the frames started later, by ``ENABLE``
or by ``SINGLE``. A single frame with a test mode set is a one-shot bad frame.

.. table:: Example, ``FRAME_LEN`` = 64, taps 0 and 3, ``CUT_EN`` with the reset settings (``C`` = 2)

   ======================== ===== ===== ===== ===== ===== ===== ======= ======= =======
   edge                     t0    t0+1  t0+2  t0+3  t0+4  t0+5  ...     t0+64   t0+67
   ======================== ===== ===== ===== ===== ===== ===== ======= ======= =======
   ``frame_start_out[0]``   1     0     1     0     0     0     0       1       0
   ``frame_start_out[1]``   0     0     0     1     0     1     0       0       1
   ======================== ===== ===== ===== ===== ===== ===== ======= ======= =======

7. Skew measurement
===================

Arrival
-------

The arrival of link ``k`` in frame ``n`` is the first edge ``t`` with
``t0(n) < t < t0(n) + L(n)`` at which ``link_data[8k](t) = 1``; its *offset* is
``a(k) = t - t0(n)``, from 1 to ``L(n) - 1``, and its *byte* is ``link_data[8k+7:8k](t)``.
This is the element's ``ta`` rule (element specification, "Frame timing"): the byte at the
frame-start edge belongs to the ending frame and is never an arrival, and a level counts,
not an edge, so a link still high from the ending frame arrives at offset 1, as the element
would take it. A link with no such edge has no arrival in that frame.

A link whose active bit is high at ``t0(n)`` itself is *active at the frame-start edge* of
frame ``n``; the edge mask and the count of such links are reported with frame ``n``.

The arrivals are measured against the generated frame start (tap 0). A fabric driven
through output ``j`` with tap ``d`` and transmitters counting from that output put their
routing bytes at offset ``LAUNCH + d``; set ``EXPECT`` accordingly.

Per-frame results
-----------------

Over the links with an arrival in frame ``n`` (the set ``A``):

.. table:: Results of frame ``n``

   ==================== ==========================================================================
   result               value
   ==================== ==========================================================================
   earliest             ``min a(k)`` over ``A``; 0 if ``A`` is empty
   latest               ``max a(k)`` over ``A``; 0 if ``A`` is empty
   skew                 latest - earliest
   arrived              ``|A|``, and the mask of ``A``
   edge                 number and mask of the links active at ``t0(n)``
   frame number         section 5, "Frame counter"
   ==================== ==========================================================================

.. table:: Per-link updates by frame ``n`` (settings of frame ``n``, section 5)

   ==================== ==========================================================================
   field                update
   ==================== ==========================================================================
   ``LAST``             arrived flag, offset and byte of frame ``n`` (0 when no arrival)
   ``MIN``, ``MAX``     on an arrival: ``min(MIN, a(k))``, ``max(MAX, a(k))``; unchanged otherwise
                        (no data: ``MIN`` = 0xFFFF, ``MAX`` = 0)
   ``COUNT``            +1 on an arrival, saturating at 0xFFFFFFFF
   skew error           sticky, set when ``a(k) - earliest > SKEW_TOL``
   expect error         sticky, set when ``a(k) > EXPECT + EXPECT_TOL`` or
                        ``a(k) < EXPECT - EXPECT_TOL`` (no lower bound when ``EXPECT_TOL >= EXPECT``)
   ==================== ==========================================================================

Frame-wide: ``MEAS_COUNT`` +1 (saturating); ``EDGE_COUNT`` +1 (saturating) if any link was
active at ``t0(n)``; ``STATUS.FRAME_DONE`` set; ``STATUS.SKEW`` set if any link's skew
error condition holds in this frame, ``STATUS.EXPECT`` likewise, ``STATUS.EDGE`` if any
link was active at ``t0(n)``.

Commit timing
-------------

Let ``E(n) = t0(n) + L(n)``, the edge after frame ``n``'s last position (the next frame's
``t0`` when the frames run back to back). Every result and update of frame ``n`` is
committed together at edge ``E(n) + 8``: ``R(c)`` shows it from ``c = E(n) + 8``, and a read
completing at ``w`` returns it when ``w >= E(n) + 10``, and the previous frame's results
when ``w < E(n) + 10``. The last frame before a stop is committed the same way. The latency
does not depend on ``NUM_LINKS`` or on the frame length, and because every frame is at
least 57 cycles long, the commits of consecutive frames are exactly ``L(n)`` apart: every
frame is measured.

::

   edge    t0-4      t0-3  t0     t0+1 .. t0+L-1        t0+L = E      E+1 .. E+7        E+8
   frame   settings  timer fs on  arrivals recorded     next frame's  snapshot, 5-level  commit
           sampled   starts tap 0 (first high edge)     edge          reduction, checks

A read mid-frame returns the last committed frame's results; the arrivals of the frame in
progress are not readable. An active bit at edge ``t`` of frame ``n`` therefore reaches
the registers at edge ``E(n) + 8`` and no earlier, whatever its offset.

8. Register map
===============

All registers are 32 bits. ``RW`` read-write; ``RO`` read only (a write is an error);
``W1C`` write 1 to clear; ``WC`` any write clears; ``CMD`` write 1 acts once, reads 0.
Reserved bits read 0 and ignore writes. ``PSLVERR`` is 1, with no effect and ``PRDATA``
0, for an unmapped address (every address not listed, including ``paddr[1:0] != 0``, the
gaps of the link blocks and links ``k >= NUM_LINKS``) and for a write to an ``RO``
register.

.. table:: Register map

   ======== ==================== ===== ======================================================
   address  name                 acc.  content
   ======== ==================== ===== ======================================================
   0x000    ``ID``               RO    0x1C03_0100: block code 0x1C03, version 1.0
   0x004    ``CTRL``             RW    control (below)
   0x008    ``STATUS``           W1C   sticky events (below), reset 0
   0x00C    ``IRQ_EN``           RW    interrupt enable, same bits as ``STATUS``, reset 0
   0x010    ``FRAME_LEN``        RW    15:0 frame length, 57 .. 65,535, reset 64
   0x014    ``TAPS``             RW    ``4k+3:4k`` tap of output ``k`` (0 .. 15), reset 0
   0x018    ``TEST``             RW    7:0 ``HOLD_LEN`` (reset 2); 15:8 ``CUT_N`` (reset 1)
   0x01C    ``LAUNCH``           RW    7:0 ``LAUNCH`` (reset 6); 11:8 ``ELEM_FS_DELAY``
                                       (reset 5)
   0x020    ``EXPECT``           RW    15:0 expected arrival offset, reset 6
   0x024    ``TOL``              RW    7:0 ``SKEW_TOL`` (reset 0); 15:8 ``EXPECT_TOL``
                                       (reset 0)
   0x028    ``FRAME_COUNT``      WC    frames started
   0x02C    ``MEAS_COUNT``       WC    frames whose results were committed
   0x030    ``EDGE_COUNT``       WC    frames with a link active at their start edge
   0x034    ``RES_FRAME``        RO    number of the last committed frame
   0x038    ``RES_SPAN``         RO    15:0 earliest; 31:16 latest
   0x03C    ``RES_SKEW``         RO    15:0 skew; 21:16 links arrived; 29:24 links active
                                       at the frame-start edge
   0x040    ``RES_ARRIVED``      RO    bit ``k``: link ``k`` arrived
   0x044    ``RES_EDGE``         RO    bit ``k``: link ``k`` active at the frame-start edge
   0x048    ``LINK_SKEW_ERR``    W1C   bit ``k``: sticky skew error of link ``k``
   0x04C    ``LINK_EXPECT_ERR``  W1C   bit ``k``: sticky expect error of link ``k``
   0x100    ``LINK_LAST(k)``     RO    at 0x100 + 0x10 k: 15:0 offset; 23:16 byte;
                                       24 arrived (last committed frame)
   0x104    ``LINK_MINMAX(k)``   WC    at 0x104 + 0x10 k: 15:0 ``MIN`` (reset 0xFFFF);
                                       31:16 ``MAX`` (reset 0)
   0x108    ``LINK_COUNT(k)``    WC    at 0x108 + 0x10 k: frames with an arrival
   ======== ==================== ===== ======================================================

Counters, result and link registers reset to 0 unless stated; a clear (a write to a ``WC``
register, or ``CTRL.CLEAR``) sets the reset value (``MIN`` 0xFFFF, ``MAX`` 0, all else 0).
Fields of outputs ``k >= NUM_OUTPUTS`` in ``TAPS`` and bits ``k >= NUM_LINKS`` of the
link masks are reserved.

.. table:: ``CTRL`` (0x004)

   ===== ============ ===== ===== ==============================================================
   bit   name         acc.  reset meaning
   ===== ============ ===== ===== ==============================================================
   0     ``ENABLE``   RW    0     run the frame timer (section 5)
   1     ``SINGLE``   CMD   0     start one frame when idle (section 5)
   2     ``CLEAR``    CMD   0     clear at the write's edge every counter, result register, link
                                  register and per-link error bit; ``STATUS`` is not cleared;
                                  frames in flight commit normally afterwards
   4     ``HOLD_EN``  RW    0     frame start held high for ``HOLD_LEN`` cycles, every frame
   5     ``CUT_EN``   RW    0     extra frame start at position ``C``, every frame
   8     ``BUSY``     RO    0     the timer is busy (section 5); writes to it are ignored
   ===== ============ ===== ===== ==============================================================

A write to ``CTRL`` sets every ``RW`` field to the written value, whatever the command bits:
``CLEAR`` or ``SINGLE`` written with ``ENABLE`` 0 also clears ``ENABLE``.

.. table:: ``STATUS`` (0x008) and ``IRQ_EN`` (0x00C)

   ===== ================ ============================================================== ==============
   bit   name             set when                                                       edge
   ===== ================ ============================================================== ==============
   0     ``FRAME_DONE``   a frame's results are committed                                ``E + 8``
   1     ``SKEW``         a link arrived more than ``SKEW_TOL`` after the earliest       ``E + 8``
   2     ``EXPECT``       a link arrived outside ``EXPECT`` +- ``EXPECT_TOL``            ``E + 8``
   3     ``EDGE``         a link was active at the frame-start edge                      ``E + 8``
   4     ``LEN_ERR``      a ``FRAME_LEN`` write was refused                              ``w``
   5     ``SINGLE_ERR``   a ``SINGLE`` command was ignored (timer busy)                  ``w + 1``
   6     ``CUT_ERR``      a frame with ``CUT_EN`` had ``C`` outside ``[1, L-1]``         ``t0 - 2``
   ===== ================ ============================================================== ==============

9. Misuse
=========

.. table:: Response to misuse

   ================================= ================================================================
   misuse                            response
   ================================= ================================================================
   ``FRAME_LEN`` 0 or below 57       write refused, old value kept, ``LEN_ERR``
   tap, length or any frame setting  accepted into the register at once; used from the first frame
   written during a frame            with ``t0 >= w + 4``; pulses already generated keep their tap
   ``ENABLE`` cleared mid-frame      the frame runs to its end and is measured; no frame follows
   ``SINGLE`` while busy             ignored, ``SINGLE_ERR``
   test mode set while stopped       nothing emitted; applies to the next frames started
   ``HOLD_LEN`` 0                    same as 1: a normal pulse
   ``HOLD_LEN >= FRAME_LEN``         the output is high for the whole frame (continuously while
                                     running)
   cut point ``C`` outside the frame no extra pulse, ``CUT_ERR`` for every such frame
   ``EXPECT_TOL >= EXPECT``          no lower bound on the expected window
   unmapped address, ``RO`` write,   ``PSLVERR``, no effect, ``PRDATA`` 0
   unaligned address
   link active at the frame-start    not an arrival; counted in the edge results, ``EDGE``
   edge
   counters at 0xFFFFFFFF            they stay there until cleared
   ================================= ================================================================

10. Reset
=========

``rst_n`` is asserted asynchronously and released synchronously by the integrator. Low,
it clears all state asynchronously: outputs 0, the timer idle with ``ENABLE`` 0, every
register at its reset value, the delay lines empty, no frame or measurement in
flight. After reset nothing is emitted until software sets ``ENABLE`` or ``SINGLE``. A
frame in progress when ``rst_n`` falls is neither completed nor measured: its pulses
still in the delay lines are dropped and its results are never committed.
The clear takes effect as soon as ``rst_n`` falls, also between edges: a pulse that falls
and rises between edges ``t-1`` and ``t`` leaves the block in the reset state for edge
``t``, which then samples its inputs (APB and links) as the first edge after a reset does.

11. Microarchitecture
=====================

Cycle ``c`` is the clock period after edge ``c``. The timer runs three cycles ahead of the
generated frame start (the waveform register, the delay line and the output flop), so its
frame-start cycle is ``t0 - 3`` and it decides and samples the settings in cycle
``t0 - 4``. The measurement side runs in pin time: the link input flops hold
``link_data(c)`` in cycle ``c``.

.. table:: Pipeline of frame ``n`` (register contents per cycle)

   ============= ===================================== ===================================
   cycle         output side                           measurement side
   ============= ===================================== ===================================
   ``t0-4``      timer decides; settings sampled       --
   ``t0-3``      timer position 0; ``C``, length,      --
                 taps of frame ``n`` in the timer
   ``t0-2``      waveform register high                --
   ``t0-1``      delay line (tap ``d`` enters at       --
                 stage ``d``); output flop at tap 0
   ``t0``        pin high at tap 0                     position 0: edge bits, arrivals reset
   ``t0+p``      --                                    first high active bit: offset ``p``
   ``E``         --                                    last arrival value final; snapshot
   ``E+1``       --                                    snapshot registers; reduction level 1
   ``E+2..E+5``  --                                    reduction levels 2 to 5 (pairs of
                                                       earliest, latest, counts)
   ``E+6``       --                                    earliest + ``SKEW_TOL``, skew,
                                                       ``EXPECT`` -+ ``EXPECT_TOL``
   ``E+7``       --                                    per-link compares, min/max,
                                                       saturating increments
   ``E+8``       --                                    committed
   ============= ===================================== ===================================

The reduction is a tree of five levels over 32 leaves (unused leaves carry no arrival), so
its latency is fixed for every ``NUM_LINKS``. Each stage holds one 16-bit compare and a
select, or one 17-bit add, inside the 2 ns budget at 500 MHz. The snapshot registers stay
stable for a whole frame, so the per-link compares read them directly.

.. table:: Units

   ===================== =====================================================================
   unit                  function
   ===================== =====================================================================
   ``ucs_fsg_regs``      APB3 slave (input flops, one wait state), registers, status, irq,
                         ``MEAS_COUNT`` and ``EDGE_COUNT``, registered read mux
   ``ucs_fsg_timer``     start/stop, frame position, settings per frame, ``FRAME_COUNT``,
                         measurement strobes (position 0, arrival window, end of frame)
   ``ucs_fsg_testseq``   single-frame command, held-high and extra frame start: the tap-0
                         waveform register and the taps that travel with it
   ``ucs_fsg_outstage``  per output a 16-stage delay line into which a pulse enters at the
                         stage of its frame's tap; output flops
   ``ucs_fsg_arrival``   per link: input flop, edge bit, first arrival offset and byte
   ``ucs_fsg_skew``      snapshot, 5-level reduction (earliest, latest, arrived and edge
                         counts), thresholds, per-frame results, commit strobe
   ``ucs_fsg_lstat``     per link: ``LAST``, ``MIN``, ``MAX``, ``COUNT``, sticky errors
   ===================== =====================================================================

Bound checkers (simulation only): ``ucs_fsg_timer_chk`` (position below the length, frame
length never below 57, start, back-to-back and stop transitions, settings stable inside a
frame, measurement strobes and position three cycles behind the timer, frame counter steps
by 0 or 1 and saturates), ``ucs_fsg_skew_chk`` (a commit for edge ``E + 8`` after every
frame end and at no other time, frame ends at least 57 cycles apart, the snapshot stable
between them, earliest, latest, skew, counts and skew threshold equal to the checker's own
reduction of the snapshot), and the common APB3 protocol checker on the slave port. None
of them checks across a reset, not even a pulse that falls and rises between two edges.

12. Verification targets
========================

* Every output pin and every register read equals the reference model, zero mismatches,
  at the default parameters and at the extremes of ``NUM_OUTPUTS`` and ``NUM_LINKS``.
* Every frame measured: one commit per frame, and ``MEAS_COUNT`` equals ``FRAME_COUNT``
  once the last frame's results are committed (edge ``E + 8`` of the last frame).
* 500 MHz on ASAP7 at the slow corner in synthesis (``make synth-fsgen``).

13. Verification plan
=====================

The model and the benches were written from this specification alone, independently of the
RTL; they read the top's pins, never the RTL, for expected values.

.. table:: What is checked, and by which make target

   ========================================================== ======================
   check                                                      target
   ========================================================== ======================
   edge-by-edge model: frame start outputs, ``irq`` and       ``make test-fsgen``
   ``pready`` at every edge, every APB response, at
   NUM_OUTPUTS/NUM_LINKS 4/16, 1/1, 8/32 and 2/4
   every frame measured: after a clear, ``n`` frames give     ``make test-fsgen``
   ``FRAME_COUNT = MEAS_COUNT = n``; frames generated equal
   frames measured plus frames dropped by a reset
   the generator driving a real ``ucs_fabric16``: every       ``make test-fsgen``
   programmed per-link skew read back, every fabric pin
   against the element model, also under the test modes
   deliberate test bugs on copies (model commit latency 9,    ``make test-fsgen``
   back elements at frame-start delay 5) caught
   bound checkers: frame timer, skew unit, APB protocol       ``make test-fsgen``
   500 MHz at the slow corner, synthesis and floorplan        ``make synth-fsgen``
   ========================================================== ======================

Directed cases: register reset values, field masks, refused frame lengths (0, 1, 56) and
accepted ones (57, 65,535), every PSLVERR case, write-1-to-clear, clear-by-write and
``CTRL.CLEAR``, each on the edge of its hardware update; timer start, stop, restart and
``SINGLE`` around the decision cycle; every test mode, also while stopped, hold lengths 0 to
255 and at least ``FRAME_LEN``, cut positions in range, at 1 and ``L-1``, at 0, negative and
beyond; tap changes in and around the decision cycle; one late link, one early link, all
aligned, links that never arrive, a link active only at the frame-start edge, arrivals at
offsets 1 and ``L-1``, a link held high, the tolerance boundaries; the longest and shortest
frames; reset mid-frame, inside the commit pipeline and with pulses in flight; random
initial state; random runs on fixed seeds. Each test requires its own cover events (34
kinds) and fails when one is missing.

Saturation of the 32-bit counters, out of reach by counting (2^32 frames), is checked by
depositing ``FRAME_COUNT``, ``MEAS_COUNT``, ``EDGE_COUNT`` and ``LINK_COUNT`` just below the
limit (``make test-fsgen``: the ``saturate`` test, and a deliberate test bug on a copy of the
RTL with ``FRAME_COUNT`` wrapping, which it catches). Not checked: two status writes closer
together than the APB allows, ``prdata`` and ``pslverr`` outside a transfer's completion, a reset during an APB
transfer.
