======================================================
ucalegon-switch: cell traffic generator (``ucs_tgen``)
======================================================

:Scope: ``ucs_tgen``, the cell traffic generator for bringing up a rebuilt element or
        16x16 fabric: one stream of synthesized test cells per fabric input link.
:Related: the fabric-link specification (ucalegon-switch: fabric cell, link protocol,
          transmitter and receiver), sections "Fabric cell", "Routing byte", "Link timing"
          and "ucs_lnk_tx: fabric-link transmitter"; the library specification
          (ucalegon-switch: library cells of the companion blocks), sections
          "ucs_lib_prbs31: PRBS-31 byte step" and "ucs_lib_ram_sp: one-port RAM wrapper";
          the element's specification (ucalegon-switch: switching element and fabric),
          sections "Frame timing", "Arbitration" and "The 16x16 fabric".

.. contents::
   :local:
   :depth: 1

1. Overview
===========

The generator drives every fabric input link of an element or a 16x16 fabric with test
cells that the traffic checker (``ucs_tchk``) at the fabric outputs verifies on its own:
the header names the source and the destination, the payload carries the flow's sequence
number, the number of the frame in which the cell was first launched, and PRBS-31 bytes
seeded from these fields. Nothing is stored: a cell is synthesized byte by byte on the
transmitter's request schedule, and a cell that is not acknowledged is resent with the
same bytes.

``NUM_LINKS`` streams (default 16), one per link, each with its own fabric-link
transmitter ``ucs_lnk_tx``. Per stream: destination (fixed, incrementing over a mask,
pseudo-random over a mask), priority (fixed, pseudo-random), load (``K`` of every ``M``
frames, pseudo-random), a cell count limit, and counters. One global run bit starts and
stops all streams; the link settings (deployment, ``LAUNCH``, ``ACK``, frame length, retry
limit) are common to all transmitters.

2. Test cell
============

The test cell is the fabric cell of the fabric-link specification (section "Fabric cell")
with a header and payload of its own. The traffic checker's specification cites this
section; ``rtl/include/ucs_tcell_defs.vh`` holds its constants. Byte index ``k`` is the
transmitter's request index: cell byte ``4 + k`` on the link, ``k = 0 .. 51``.

2.1 Fields
----------

A cell has four fields, fixed when the cell is first launched and kept by every retry:

.. table:: Cell fields

   =============== ======= ==================================================================
   field           width   value
   =============== ======= ==================================================================
   ``src``         4       the stream's index, the fabric input link it drives (0 ..
                           ``NUM_LINKS - 1``)
   ``dest``        4       the destination port (section 4), 0 .. 15 in the 16x16 fabric,
                           0 .. 3 in the 4x4 element
   ``prio``        1       the priority, 1 = high
   ``seq``         16      the sequence number of the flow ``(src, dest)``
   ``frame``       32      the number of the frame of the cell's first launch (section 2.3)
   =============== ======= ==================================================================

A flow is a pair ``(src, dest)``; priority is not part of it. Its sequence number is 0 for
the flow's first cell after reset and one more for each new cell of the flow, modulo
2^16; a retried cell keeps its number. Numbers are assigned at a cell's first launch, in
launch order, so the cells of a flow leave the generator with consecutive numbers; a cell
dropped at the retry limit leaves a gap that the checker counts as a loss. Only reset
clears the numbers (no register does: the checker tracks the same flows from its own
reset).

2.2 Bytes
---------

.. table:: Header and payload, request index ``k`` (cell byte ``4 + k``)

   ========= =================================================================================
   ``k``     content
   ========= =================================================================================
   0         header octet 1: ``{4'h0, src}`` (GFC = 0, VPI bits 7:4 = ``src``)
   1         header octet 2: ``{dest, 4'h0}`` (VPI bits 3:0 = ``dest``, VCI bits 15:12 = 0)
   2         header octet 3: 0x02 (VCI bits 11:4)
   3         header octet 4: ``{3'b000, prio, 4'b0000}`` (VCI bits 3:0 = ``prio``, PT = 0,
             CLP = 0)
   4, 5      ``seq``, most significant byte first
   6 .. 9    ``frame``, most significant byte first
   10 .. 51  42 PRBS-31 bytes ``P(1) .. P(42)``
   ========= =================================================================================

The header is a UNI header without HEC: GFC 0, VPI ``{src, dest}``, VCI 0x0020 for a
low-priority and 0x0021 for a high-priority cell, PT 0, CLP 0.

*PRBS bytes.* The register of ``ucs_lib_prbs31`` (library specification, section
"ucs_lib_prbs31: PRBS-31 byte step") is seeded with the 31-bit value

    ``seed = {1'b1, src[3:0], dest[3:0], seq[15:0], frame[5:0]}``

(bit 30 first; the leading one keeps the register non-zero). ``r(0) = seed`` and
``r(i) = prbs_out(r(i-1))``; payload byte ``P(i)`` is ``prbs_byte`` of the step from
``r(i-1)`` to ``r(i)``, that is ``r(i)[7:0]``. The first payload byte is therefore one
step from the seed, not the seed itself.

The rest of the fabric cell comes from the transmitter: the routing byte (fabric-link
specification, section "Routing byte"), two pad bytes 0x00, the tag (bit 0 = 1, bit 1 =
``prio``, bits 5:2 = ``src``) and the link CRC over the tag and the 52 bytes above
(fabric-link specification, section "Link CRC").

2.3 Frame numbering
-------------------

Generator and checker count frame starts from reset. A *frame start* is an edge at which
``frame_start`` is high (level sensitive, as in the element and the transmitter: a frame
start held high for ``n`` edges is ``n`` frame starts), counted only while ``rst_n`` is
high. Frame ``n`` begins at the ``(n+1)``-th frame start after reset: the first frame start
after reset begins frame 0. Numbers are 32 bits and wrap from 0xFFFFFFFF to 0.

A launch belongs to the frame whose start is the last frame start before the routing
byte: with the routing byte on the link at edge ``ta``, the cell's ``frame`` is the number
of frame starts at edges before ``ta`` (since reset) minus one. For a launch at
``ta = t0 + LAUNCH`` that is the frame begun at ``t0``. A frame start at ``ta`` itself
(which cuts the cell) does not count for it. A retried cell keeps the ``frame`` of its
first launch, so the checker's latency (its own frame number at arrival minus ``frame``)
includes the frames lost to retries.

2.4 Worked example
------------------

Source 6, destination 9, high priority, sequence number 0x0102, first launched in frame 5.
Computed in Python, bit-serially (PRBS-31 shift by shift, the link
CRC bit by bit) and cross-checked: the CRC by long division, the first PRBS bytes against
the library specification's worked values::

   header octets     06 90 02 10       VPI 0x69, VCI 0x0021, PT 0, CLP 0
   seed              {1, 0110, 1001, 0000 0001 0000 0010, 000101} = 0x5A404085

   k =  0 ..  7      06 90 02 10 01 02 00 00
   k =  8 .. 15      00 05 10 84 89 5B 29 41
   k = 16 .. 23      87 04 C6 9B 7E 45 E4 81
   k = 24 .. 31      18 D5 81 13 BC F3 13 1C
   k = 32 .. 39      B6 D7 17 F2 00 DF 50 C4
   k = 40 .. 47      0C 4B AD C8 DC 2D 87 1C
   k = 48 .. 51      7A 83 7F FF

   tag (cell byte 3)                      0x1B   present, high priority, source 6
   link CRC (cell byte 56)                0xC4   over the tag and k = 0 .. 51
   routing byte, 16x16 fabric             0x6B   back 2, output 1, both priority bits
   routing byte, 4x4 element              0x07   route dest[1:0] = 1, priority

Destination 9 lies outside the 4x4 element's ports, so a generator in that deployment
never draws it (section 4); the 4x4 routing byte above is the one the transmitter would
form, for a checker's own tests. A cell the 4x4 deployment does send, source 2,
destination 1, low priority, sequence number 0, frame 0 (seed 0x48400000)::

   k =  0 ..  7      02 10 02 00 00 00 00 00
   k =  8 .. 15      00 00 14 80 00 01 61 00
   k = 16 .. 23      00 14 D2 00 01 64 84 00
   k = 24 .. 31      14 81 48 01 61 16 10 14
   k = 32 .. 39      D3 4D 21 64 92 48 54 80
   k = 40 .. 47      00 15 E1 00 01 75 D2 00
   k = 48 .. 51      15 B6 84 01

   tag 0x09, link CRC 0x6D, routing byte 0x05 (4x4 element), 0x41 (16x16 fabric)

3. Pins
=======

Link ``k`` of a byte bus occupies bits ``8k+7 : 8k``; link ``k`` of a one-bit bus is bit
``k``. Every output is driven straight from a flop. Every input goes straight into a flop,
except ``frame_start``, which also enters the transmitters' next-value logic at its own
edge (fabric-link specification, section "Pins" of the transmitter): the integrator drives
it from a flop, the same frame start generator output as the element or fabric.

.. table:: Parameter of ``ucs_tgen``

   ============= ========= ========= ======================================================
   parameter     values    default   meaning
   ============= ========= ========= ======================================================
   ``NUM_LINKS`` 1 .. 16   16        streams, one per fabric input link; stream ``k``
                                     drives link ``k`` and is source port ``k``
   ============= ========= ========= ======================================================

.. table:: ``ucs_tgen`` pins

   ================= ===== ================ ======= =========================================
   pin               dir   width            reset   meaning
   ================= ===== ================ ======= =========================================
   ``clk``           in    1                --      the switch clock, rising edge
   ``rst_n``         in    1                --      asynchronous assert, active low;
                                                    released synchronously by the integrator
   ``frame_start``   in    1                --      the fabric's external frame start ``t0``
   ``link_data``     out   8 x NUM_LINKS    0x00    fabric input link ``k`` (the
                                                    transmitter's ``data_out``)
   ``link_ack``      in    NUM_LINKS        --      the element's ``ack_to_input`` of link
                                                    ``k``
   ``psel``          in    1                --      APB3 select
   ``penable``       in    1                --      APB3 enable (access phase)
   ``pwrite``        in    1                --      APB3 direction, 1 = write
   ``paddr``         in    12               --      APB3 byte address
   ``pwdata``        in    32               --      APB3 write data
   ``prdata``        out   32               0       APB3 read data
   ``pready``        out   1                0       APB3 ready
   ``pslverr``       out   1                0       APB3 error response
   ``irq``           out   1                0       level interrupt: ``STATUS & IRQ_EN``
                                                    non-zero
   ================= ===== ================ ======= =========================================

Conventions as in the fabric-link specification: every pin is sampled at rising edges of
``clk``; ``x(t)`` is the value of ``x`` at edge ``t``; a flop that loads at edge ``t``
shows its new value at edge ``t + 1``; intervals are half open. ``R(c)`` is the content of
register ``R`` in cycle ``c``, the clock period after edge ``c``: a register loaded at edge
``w`` holds its new value from ``R(w)`` on and is sampled with it at edge ``w + 1``.

4. Streams
==========

::

              +----------------------------------- ucs_tgen ----------------------------------+
   APB3 ----->| ucs_tgn_regs: registers, status, irq, read mux  <---- counters, state ----+    |--> irq
              |      | common link settings (all transmitters)                            |    |
              |      | stream settings                                                    |    |
              |      v                                                                    |    |
   frame_  -->| ucs_tgn_frame: frame number, draw frames                                  |    |
   start   |  |      | draw go, frame number                                              |    |
           |  |      v                   ucs_tgn_stream x NUM_LINKS                       |    |
           |  |  +---------------------------------------------------------------------------+ |
           |  |  | ucs_tgn_draw: settings of the frame, LFSR, load, destination, priority    | |
           |  |  |      | push (dest, prio)                                                  | |
           |  |  |      v                                                                    | |
           |  |  | ucs_tgn_queue: two cells; head = the offer; first-launch fields,          | |
           |  |  |      | flow sequence store (ucs_lib_ram_sp 16 x 16)                        | |
           |  |  |      v                                                                    | |
           +--|->| ucs_lnk_tx <---- cell_data ---- ucs_tgn_synth: header, seq, frame, PRBS-31 |-|--> link_data[k]
              |  |      | results                                                            |<|--- link_ack[k]
              |  |      v                                                                    | |
              |  | ucs_tgn_counters: launched, delivered, retries, drops, skips              | |
              |  +---------------------------------------------------------------------------+ |
              +--------------------------------------------------------------------------------+

Each stream offers its cells to its own transmitter, one at a time, and holds each offered
cell until the transmitter reports it delivered or dropped (``cell_new`` tied to 0: a
retried cell is resent unchanged, fabric-link specification, section "Cell source and byte
schedule"). Between the draws and the transmitter sits a queue of two cells: the *head*
is the offer; the second cell waits for the head's final result. The queue lets a stream
draw the next frame's cell while the current one is still in flight, so that a cell goes
out in every frame at full load.

4.1 Run control and draw frames
-------------------------------

``CTRL.RUN`` starts and stops all streams; ``S_CTRL.ENABLE`` of each stream enables it.
Both act only at draw frames.

A frame start at edge ``t0`` is a *draw frame* unless another draw frame started at
``t0 - 1``, ``t0 - 2`` or ``t0 - 3``: the draw of a frame takes four edges, and frame
starts that follow a draw frame closer than that (a frame start held high, an extra frame
start of a bring-up test mode) start frames, count for the frame number and go to the
transmitters, but draw nothing. With frames of 57 cycles or more every frame is a draw
frame. Draw frames are the same for all streams.

Each stream takes its settings for a draw frame from the registers as they are in cycle
``t0``, ``R(t0)``: a write completing at edge ``w`` applies to draw frames with
``t0 >= w`` and to none before. Let ``S`` be these settings. At the draw frame:

* ``serr`` (*stream error*): the stream's settings are inconsistent (table below).
* ``on = RUN and ENABLE and not serr``.
* ``start = on and not on_prev``, where ``on_prev`` is ``on`` of the stream's previous
  draw frame (0 after reset). A start begins a *run*: the LFSR is loaded with ``SEED``,
  the cells left to draw with ``LIMIT``, the load pattern position with 0 and the
  incrementing destination pointer with 15.
* ``eligible = on and (LIMIT of the run is 0 or cells left > 0)``.

An eligible draw frame steps the LFSR, advances the load pattern and decides whether a
cell is *due* (section 4.3); a due cell is *drawn* if the queue has room (section 4.6),
otherwise it is *skipped*. A frame that is not eligible changes nothing but ``on_prev``.
Clearing ``RUN`` or ``ENABLE`` stops drawing from the next draw frame; cells already drawn
are still sent and retried until delivered or dropped. Setting it again starts a new run
(the sequence numbers continue: they are never restarted but by reset).

.. table:: Stream errors (``serr``), from the settings of the draw frame

   ======================================== =================================================
   condition                                why
   ======================================== =================================================
   ``DEST_MODE = 3``                        reserved code
   ``DEST_MODE = FIXED``, ``DEPLOY = 0``,   destination outside the 4x4 element's ports
   ``DEST > 3``
   ``DEST_MODE`` ``INCR`` or ``RANDOM``,    no destination to choose from
   ``MASK = 0``
   ``DEST_MODE`` ``INCR`` or ``RANDOM``,    a destination outside the 4x4 element's ports
   ``DEPLOY = 0``, ``MASK[15:4] != 0``
   ``LOAD_MODE = PATTERN``, ``M = 0``       no pattern period
   ``SEED = 0``                             an LFSR loaded with zero stays zero
   ======================================== =================================================

A stream with ``serr`` is off: it draws nothing, and because ``on_prev`` becomes 0, the
first draw frame after the error is corrected starts a new run. ``RUN and ENABLE and
serr`` at a draw frame sets ``STREAM_ERR`` bit ``k`` and ``STATUS.STREAM_ERR`` (section 7).
A stream's errors are judged only from its settings; the link settings that all
transmitters share are judged by the transmitters (``STATUS.CFG_ERR``).

4.2 LFSR
--------

Each stream has a 31-bit LFSR, the register of ``ucs_lib_prbs31`` (library specification,
section "ucs_lib_prbs31: PRBS-31 byte step"), loaded with ``SEED[30:0]`` at a start. At
every eligible draw frame it takes three byte steps:

    ``r1 = prbs_out(r)``, ``r2 = prbs_out(r1)``, ``r3 = prbs_out(r2)``; the new register
    is ``r3``; the three draws are ``u_load = r1[7:0]``, ``u_prio = r2[7:0]``,
    ``u_dest = r3[7:0]``.

All three draws are taken at every eligible frame, whatever the modes, so the sequence of
each stream depends only on its seed and on the number of eligible frames since its start.
The LFSR does not step in frames that are not eligible.

4.3 Load
--------

.. table:: Load modes (``S_CTRL.LOAD_MODE``)

   ============== ====== ==============================================================
   mode           code   a cell is due in an eligible frame when
   ============== ====== ==============================================================
   ``PATTERN``    0      ``pos < K``; then ``pos = pos + 1``, or 0 if ``pos + 1 >= M``
   ``RANDOM``     1      ``u_load < LOAD_PROB``: probability ``LOAD_PROB / 256``
   ============== ====== ==============================================================

``pos`` is the pattern position, 0 at a start and advanced at every eligible frame in both
modes (so switching to ``PATTERN`` during a run continues where the count stands). ``K``,
``M`` and ``LOAD_PROB`` are 8-bit fields of ``S_LOAD``. ``K >= M`` gives a cell in every
eligible frame, ``K = 0`` none; the first frame of a run is due when ``K >= 1``. ``M`` is
read with ``>=`` so that a smaller ``M`` written during a run wraps the position at once.
Full load is ``PATTERN`` with ``K = M``; ``LOAD_PROB = 0`` gives no cell, 255 a cell in
255 of 256 frames on average.

4.4 Destination
---------------

.. table:: Destination modes (``S_CTRL.DEST_MODE``)

   ============ ====== =================================================================
   mode         code   destination of a drawn cell
   ============ ====== =================================================================
   ``FIXED``    0      ``DEST``
   ``INCR``     1      the lowest set bit of ``MASK`` above ``ptr``; if there is none, the
                       lowest set bit of ``MASK``. ``ptr`` becomes that destination
   ``RANDOM``   2      with ``P = popcount(MASK)`` and ``n = floor(u_dest * P / 256)``
                       (``0 <= n < P``): the ``n``-th set bit of ``MASK``, counting from 0
                       at bit 0
   (reserved)   3      stream error
   ============ ====== =================================================================

``ptr`` is 15 at a start, so the first incrementing destination of a run is the lowest set
bit of the mask; it changes only when a cell is drawn in ``INCR`` mode (a skipped due cell
does not move it). Example: ``MASK = 0x0124`` (destinations 2, 5, 8) gives 2, 5, 8, 2, ...
in ``INCR``; in ``RANDOM`` ``P = 3`` and ``u_dest`` 0 .. 85 gives 2, 86 .. 170 gives 5,
171 .. 255 gives 8.

In the 4x4 element deployment (``DEPLOY = 0``) the destinations are 0 .. 3: a fixed
destination above 3 or a mask with any bit above 3 is a stream error, never truncated, so
that a stream never sends a cell whose header names a port that its routing byte cannot
reach. A mask with no bit set is a stream error in both deployments.

4.5 Priority
------------

.. table:: Priority modes (``S_CTRL.PRIO_MODE``)

   ============ ====== ================================================================
   mode         code   priority of a drawn cell
   ============ ====== ================================================================
   ``FIXED``    0      ``S_CTRL.PRIO``
   ``RANDOM``   1      1 (high) when ``u_prio < PRIO_PROB``: probability
                       ``PRIO_PROB / 256``
   ============ ====== ================================================================

4.6 Queue, offer and count limit
--------------------------------

The queue holds up to two drawn cells, each a destination and a priority; ``src`` is the
stream's index. ``cell_valid`` is high while the queue holds a cell, and the head's fields
are the offer. The queue changes only at two kinds of edges:

* *Pop*: at an edge ``t`` with ``lnk_tx_delivered(t)`` or ``lnk_tx_dropped(t)`` the head
  leaves and the second cell, if any, becomes the head; the new offer is seen by the
  transmitter at ``t + 1`` (fabric-link specification: ``o >= d + 2``).
* *Push*: at edge ``t0 + 4`` of a draw frame with a due cell. The cell is drawn if the
  queue, after that edge's pop, holds fewer than two cells; it enters behind the cells
  already held and is seen by the transmitter from ``t0 + 5``. Otherwise it is skipped:
  ``S_SKIPS`` counts it and ``STATUS.SKIP`` is set.

A cell that has been drawn is never withdrawn: once in the queue it is offered, launched
and resent until its final result, whatever ``RUN``, ``ENABLE`` or the stream's settings
do. A drawn cell lowers the cells left of a run with a non-zero ``LIMIT`` by one; when the
count reaches 0 the stream is *exhausted* and draws no more until a new start. A pop that
leaves the queue empty while the stream is exhausted (``S_STATE.EXHAUSTED`` sampled at the
pop's edge) *finishes* the run: ``STREAM_DONE`` bit ``k`` and ``STATUS.DONE`` are set.
``LIMIT = 0`` runs until stopped.

A stream whose settings, or the link settings, never let its head launch keeps the cell:
the queue fills and every further due cell is skipped.

4.7 First launch, sequence number and frame
-------------------------------------------

A ``lnk_tx_launch`` pulse at edge ``ta`` is the *first launch* of the head if the head has
not been launched before, otherwise a resend. At the first launch:

* ``frame`` is the frame number of section 2.3, the number of the frame in progress at
  ``ta - 1`` (the frame counter's value before any frame start at ``ta``);
* ``seq`` is read from the stream's flow sequence store at the head's destination, and the
  store's entry becomes ``seq + 1`` (modulo 2^16). Every entry is 0 after reset.

Both stay with the head until it leaves the queue; every resend sends them again, and the
PRBS bytes, computed from them, are the same bytes. The fields ``src``, ``dest`` and
``prio`` were fixed when the cell was drawn.

4.8 Bytes on the request schedule
---------------------------------

The transmitter requests byte ``k`` at edge ``ta + k`` (``lnk_tx_rd_en``,
``lnk_tx_rd_idx = k``, ``k = 0 .. 51``) and takes it from ``cell_data`` at ``ta + k + 2``.
The stream's synthesizer registers the request (edge ``ta + k``) and the byte (edge
``ta + k + 1``), so ``cell_data(ta + k + 2)`` is byte ``k`` of section 2.2 for the head.
The PRBS register is loaded with one step from the seed at the request ``k = 10`` and
steps once at each further request (``k = 11 .. 51``); the transmitter's requests are
consecutive from 0 to 51 (or stop at a cut), so the ``i``-th PRBS request returns
``P(i)``. A resend restarts the requests at 0 and the PRBS register from the seed at
``k = 10``. The sequence number is in place at ``ta + 2`` and the frame number at
``ta + 1``, before their first requests.

5. Frame and launch timing
==========================

5.1 Draw pipeline
-----------------

.. table:: A draw frame starting at edge ``t0`` (register contents per cycle)

   =========== ========================================================================
   cycle       content
   =========== ========================================================================
   ``t0``      frame number incremented; draw frame decided (no draw frame in the three
               edges before)
   ``t0 + 1``  settings of the frame taken from ``R(t0)``: ``serr``, ``on``, ``start``;
               at a start ``LFSR = SEED``, cells left ``= LIMIT``, ``pos = 0``,
               ``ptr = 15``; ``S_STATE.ON``
   ``t0 + 2``  eligible: LFSR stepped three bytes, ``pos`` advanced
   ``t0 + 3``  due, destination, priority computed
   ``t0 + 4``  push or skip; cells left and ``ptr`` updated; the offer shows the new head
               from here if the queue was empty
   =========== ========================================================================

So a cell drawn into an empty queue is offered from edge ``t0 + 5``, and the transmitter
launches it at its first load edge whose offer edge ``o = ta - 2`` is at or after
``t0 + 5``: in the same frame when ``LAUNCH >= 7``, otherwise (and in both deployments'
defaults, ``LAUNCH`` 1 and 6) in the next frame. Later cells follow one per frame while
the queue holds one.

4x4 element, ``LAUNCH = 1``, frames of 64, ``PATTERN`` with ``K = M = 1``, the first draw
frame of a run at ``t0``, every cell acknowledged; ``A``, ``B`` cells drawn at ``t0`` and
``t0'``, ``R`` routing byte::

   edge              t0   +1   +2   +3   +4   +5   ...  t0'-1  t0'  t0'+1 ...  t0'+57  t0'+58 ...  t0''-1  t0''  t0''+1
   frame_start       1    0    0    0    0    0         0      1    0           0       0           0       1     0
   draw              go   S1   S2   S3   S4                    go               
   queue (head,2nd)  -    -    -    -    -    A    ...  A      A    A     ...  A,B     B      ...  B       B     B
   cell_valid        0    0    0    0    0    1         1      1    1           1       1           1       1     1
   lnk_tx_launch     0                                         0    1 (A)                                         1 (B)
   link_data                                                        R                                              R
   lnk_tx_delivered                                                              1 (A)
   A.frame = n + 1 (the frame begun at t0'), B.frame = n + 2

16x16 fabric, ``LAUNCH = 6``: the offer edge is ``t0 + 4``, one edge before a new head is
offered, so again each cell goes out in the frame after its draw; the result of a cell
comes at ``ta + 53 = t0 + 59``, before the next frame's offer edge at any valid frame
length.

5.2 Throughput
--------------

At full load (``PATTERN``, ``K = M``) with every cell acknowledged, a stream launches one
new cell in every frame, the first one frame after the run's first draw frame (with
``LAUNCH >= 7``, in that frame), in every frame length for which the transmitter launches
in every frame (fabric-link specification, section "Throughput": ``L >= 59`` in the 4x4
element deployment, every valid ``L`` in the fabric). The cell drawn at
``t0(n)`` is pushed at ``t0(n) + 4`` behind at most one cell, the one in flight; that
cell's result comes at ``ta(n) + 56`` or ``ta(n) + 53``, and the pop makes the new cell the
offer one edge later, at or before the next offer edge under the same conditions the
transmitter needs for its own slot. A retried cell holds the head and goes out again in
the next frame; the cells behind it wait, and due cells that find two cells held are
skipped.

5.3 Frame number and frame counter
----------------------------------

The frame counter counts frame starts from reset (every edge with ``frame_start = 1``, draw
frame or not), 32 bits, wrapping. ``FRAME_COUNT(c)`` is the number of frame starts at
edges up to ``c`` (it steps at each frame start's own edge), so a read completing at ``w``
returns the frame starts at edges up to ``w - 2``; after the ``(n+1)``-th frame start it
reads ``n + 1`` and the frame in progress is ``FRAME_COUNT - 1``. It is
not a statistics counter: it cannot be cleared, because the traffic checker numbers the
same frames from its own reset, and it wraps instead of saturating, because a saturated
frame number would stop the checker's latency measurement after 2^32 frames (about nine
minutes at 500 MHz and 64-cycle frames).

5.4 Link settings
-----------------

``DEPLOY``, ``LAUNCH``, ``ACK``, ``FRAME_LEN`` and ``RETRY_LIMIT`` go from their registers
to the ``cfg_*`` pins of every transmitter, unchanged and unregistered, so every
transmitter sees the same settings at the same edge. Each transmitter applies them at its
own frame boundaries (fabric-link specification, sections "Settings" and "Frames and the
launch point"): ``LAUNCH`` at the next frame start three edges after the write, the
deployment and ``ACK`` at each launch, the retry limit at each cell's first launch. The
transmitters check them; invalid settings launch nothing and raise ``lnk_tx_cfg_err``,
which sets ``STATUS.CFG_ERR``. The streams read ``DEPLOY`` only for their destination range
(section 4.4).

6. Registers
============

6.1 Access timing
-----------------

The APB3 slave answers every transfer with two wait states: a transfer whose setup edge is
``s`` (``psel(s) = 1``, ``penable(s) = 0``) has ``pready(s+1) = pready(s+2) = 0`` and
``pready(s+3) = 1``, and completes at edge ``w = s + 3``; ``pslverr(w)`` is its response.
``pready`` is 0 at every other edge. ``prdata`` and ``pslverr`` are defined only at the
completion edge ``w`` (``prdata`` of a read); at other edges they hold the last response.
The slave registers the pins at ``s``, decodes at ``s + 1`` and selects the read data at
``s + 2``: the read multiplexer over up to 16 register banks is two stages deep at 500 MHz.

* A write completing at edge ``w`` takes effect at ``w``: the register holds the new value
  from ``R(w)`` on, and a command bit acts at ``w``.
* A read completing at ``w`` returns ``R(w-2)``. Reads have no side effects.
* ``irq(t) = |(STATUS(t-2) & IRQ_EN(t-2))``.
* A write and a hardware update of the same register at the same edge: the write applies
  first and the update to the written value. A counter cleared at the edge of an increment
  holds 1; a status bit written 1 at the edge it is set stays 1.
* A write answered with ``PSLVERR`` has no effect; an erroring read returns 0. ``PSLVERR``
  answers an unaligned address (``paddr[1:0] != 0``), an unmapped address (holes, stream
  banks ``k >= NUM_LINKS``) and a write to a read-only register.

6.2 Map
-------

.. table:: Common registers

   ========= ================= ====== ==========================================================
   address   name              acc.   content
   ========= ================= ====== ==========================================================
   0x000     ``ID``            RO     0x1C04_0100: block code 0x1C04, version 1.0
   0x004     ``CTRL``          RW     control (below)
   0x008     ``STATUS``        W1C    sticky events (section 7), reset 0
   0x00C     ``IRQ_EN``        RW     interrupt enable, same bits as ``STATUS``, reset 0
   0x010     ``DEPLOY``        RW     0: ``DEPLOY``, 0 4x4 element, 1 16x16 fabric (reset 1)
   0x014     ``TIMING``        RW     7:0 ``LAUNCH`` (reset 6); 15:8 ``ACK`` (reset 37)
   0x018     ``FRAME_LEN``     RW     15:0 programmed frame length for the transmitters' check
                                      (reset 64)
   0x01C     ``RETRY_LIMIT``   RW     7:0 retries per cell, 0 = no limit (reset 0)
   0x020     ``FRAME_COUNT``   RO     frame starts since reset, modulo 2^32 (section 5.3)
   0x024     ``STREAM_DONE``   W1C    bit ``k``: stream ``k`` finished a run (section 4.6)
   0x028     ``STREAM_ERR``    W1C    bit ``k``: stream ``k`` had a stream error (section 4.1)
   0x02C     ``STREAM_BUSY``   RO     bit ``k``: stream ``k`` holds a cell in its queue
   0x100     stream 0          --     stream bank ``k`` at ``0x100 + 0x40 k``, ``k < NUM_LINKS``
   ========= ================= ====== ==========================================================

.. table:: ``CTRL`` (0x004)

   ===== ============ ====== ====== ==============================================================
   bit   name         acc.   reset  meaning
   ===== ============ ====== ====== ==============================================================
   0     ``RUN``      RW     0      streams may draw (section 4.1)
   1     ``CLEAR``    CMD    0      clear every stream's five counters at the write's edge;
                                    reads 0
   8     ``BUSY``     RO     0      some stream holds a cell; a write leaves it alone
   ===== ============ ====== ====== ==============================================================

.. table:: Stream bank ``k``, offsets from ``0x100 + 0x40 k``

   ======= ================= ====== ==========================================================
   offset  name              acc.   content
   ======= ================= ====== ==========================================================
   0x00    ``S_CTRL``        RW     stream control (below), reset 0
   0x04    ``S_MASK``        RW     15:0 destination mask, bit ``d`` = destination ``d``
                                    (reset 0xFFFF)
   0x08    ``S_LOAD``        RW     7:0 ``K`` (reset 1); 15:8 ``M`` (reset 1); 23:16
                                    ``LOAD_PROB`` (reset 0x80); 31:24 ``PRIO_PROB`` (reset
                                    0x80)
   0x0C    ``S_LIMIT``       RW     31:0 cells per run, 0 = no limit (reset 0)
   0x10    ``S_SEED``        RW     30:0 LFSR seed (reset ``k + 1``)
   0x14    ``S_STATE``       RO     stream state (below), reset 0x0000_0F00
   0x18    ``S_REMAIN``      RO     cells left to draw in the run (0 with no limit), reset 0
   0x1C    ``S_LFSR``        RO     30:0 the LFSR register, reset 0 (loaded at the first start)
   0x20    ``S_LAUNCHED``    WC     first launches
   0x24    ``S_DELIVERED``   WC     cells delivered
   0x28    ``S_RETRIES``     WC     retry results
   0x2C    ``S_DROPS``       WC     cells dropped at the retry limit
   0x30    ``S_SKIPS``       WC     due cells skipped for want of room
   ======= ================= ====== ==========================================================

Offsets 0x34 to 0x3C are unmapped. ``WC``: any write clears the counter to 0. Unused bits
read 0 and ignore writes; bits ``k >= NUM_LINKS`` of ``STREAM_DONE``, ``STREAM_ERR`` and
``STREAM_BUSY`` are 0.

.. table:: ``S_CTRL``

   ====== ================ ====================================================================
   bits   name             meaning
   ====== ================ ====================================================================
   0      ``ENABLE``       the stream may draw while ``RUN`` is set
   2:1    ``DEST_MODE``    0 ``FIXED``, 1 ``INCR``, 2 ``RANDOM``, 3 reserved (section 4.4)
   3      ``PRIO_MODE``    0 ``FIXED``, 1 ``RANDOM`` (section 4.5)
   4      ``PRIO``         the fixed priority, 1 = high
   5      ``LOAD_MODE``    0 ``PATTERN``, 1 ``RANDOM`` (section 4.3)
   11:8   ``DEST``         the fixed destination
   ====== ================ ====================================================================

.. table:: ``S_STATE`` (read only)

   ====== ================ ====================================================================
   bits   name             meaning
   ====== ================ ====================================================================
   1:0    ``QUEUED``       cells in the queue, 0 .. 2
   2      ``IN_FLIGHT``    the head has been launched and has no final result yet
   3      ``ON``           ``on`` of the last draw frame (section 4.1)
   4      ``EXHAUSTED``    a run with a limit has no cells left to draw
   11:8   ``PTR``          the incrementing destination pointer (section 4.4)
   ====== ================ ====================================================================

.. table:: When the stream registers change (edges from a draw frame ``t0``, or from the
           pulse edge ``t`` of a transmitter result)

   ================================ =========================================================
   register                         changes at
   ================================ =========================================================
   ``S_STATE.ON``                   ``t0 + 1``
   ``S_LFSR``                       ``t0 + 1`` (loaded at a start), ``t0 + 2`` (stepped)
   ``S_REMAIN``                     ``t0 + 1`` (loaded at a start), ``t0 + 4`` (a drawn cell)
   ``S_STATE.PTR``                  ``t0 + 1`` (15 at a start), ``t0 + 4`` (a drawn cell)
   ``S_STATE.EXHAUSTED``            ``t0 + 1``, ``t0 + 4``
   ``S_STATE.QUEUED``               ``t0 + 4`` (push), ``t`` (pop)
   ``S_STATE.IN_FLIGHT``            ``ta`` (first launch), ``t`` (pop)
   ``S_LAUNCHED``                   ``ta``, the edge of the first launch's ``lnk_tx_launch``
   ``S_DELIVERED``, ``S_RETRIES``,  ``t``, the edge of ``lnk_tx_delivered``, ``lnk_tx_retry``,
   ``S_DROPS``                      ``lnk_tx_dropped``
   ``S_SKIPS``                      ``t0 + 4``
   ================================ =========================================================

``CTRL.BUSY`` and ``STREAM_BUSY`` follow ``S_STATE.QUEUED != 0``.

7. Status and interrupts
========================

``STATUS`` bits are sticky, cleared by writing 1. Each is set one edge after its event's
edge; the per-stream ``STREAM_DONE`` and ``STREAM_ERR`` bits at the same edge as their
``STATUS`` bit. ``irq`` is ``STATUS & IRQ_EN`` non-zero, registered (section 6.1).

.. table:: ``STATUS`` (0x008) and ``IRQ_EN`` (0x00C)

   ===== ================ ================================================== ===================
   bit   name             set when                                           edge
   ===== ================ ================================================== ===================
   0     ``CFG_ERR``      some transmitter's ``lnk_tx_cfg_err(t) = 1``       ``t + 1``
                          (invalid link settings)
   1     ``STREAM_ERR``   a stream had ``RUN and ENABLE and serr`` at a      ``t0 + 2``
                          draw frame
   2     ``DONE``         a stream finished a run                            ``t + 1``, ``t`` the
                                                                             pop
   3     ``DROP``         some ``lnk_tx_dropped(t) = 1``                     ``t + 1``
   4     ``SKIP``         a due cell was skipped                             ``t0 + 5``
   5     ``CUT``          some ``lnk_tx_cut(t) = 1``: a frame start cut a    ``t + 1``
                          launched cell
   ===== ================ ================================================== ===================

8. Counters
===========

Per stream, 32-bit, saturating at 0xFFFFFFFF, cleared by any write to the counter or by
``CTRL.CLEAR``; reset 0.

.. table:: What counts

   ================ ==================================================================
   counter          counts, at its edge (section 6.2)
   ================ ==================================================================
   ``S_LAUNCHED``   ``lnk_tx_launch`` pulses that are a head's first launch
   ``S_DELIVERED``  ``lnk_tx_delivered`` pulses
   ``S_RETRIES``    ``lnk_tx_retry`` pulses (each failed launch that will be resent;
                    a cut is one)
   ``S_DROPS``      ``lnk_tx_dropped`` pulses
   ``S_SKIPS``      due cells that found the queue full at the push edge
   ================ ==================================================================

Without clears or saturation, since reset: ``S_LAUNCHED = S_DELIVERED + S_DROPS + f``,
``f`` = ``S_STATE.IN_FLIGHT`` (0 or 1); the launches on the link are ``S_LAUNCHED`` plus
the resends, and the resends are ``S_RETRIES`` less one if the head awaits its resend.
Cells drawn in a run are ``LIMIT - S_REMAIN`` for a limited run.

9. Reset
========

``rst_n`` is asserted asynchronously and released synchronously by the integrator. Low, it
clears all control state at once: the links at 0x00, every register at its reset value,
``RUN`` 0, the queues empty, no draw in progress, ``on_prev`` 0, the frame counter 0, every
flow's sequence number 0 (the store's valid bits; the RAM contents are data and are not
reset), the counters and status 0, and every transmitter in its reset state. A cell in
flight when ``rst_n`` falls is lost; the checker counts it from its own reset. After reset
nothing is drawn until software sets ``RUN`` and a stream's ``ENABLE``, and nothing is
launched before a frame start. It may be asserted at any time, with no minimum low time in
clock cycles: every control flop clears asynchronously, so a pulse that falls and rises
between two edges resets the block as fully as a long one, and an APB transfer in progress
is abandoned (the master is reset with the block).

10. Misuse
==========

.. table:: Response to misuse

   =========================================== ================================================
   misuse                                      response
   =========================================== ================================================
   invalid link settings (``LAUNCH``, ``ACK``,  the transmitters launch nothing, ``CFG_ERR``;
   frame length, fabric-link specification)    streams still draw: queues fill, due cells are
                                               skipped
   stream settings inconsistent (section 4.1)  the stream is off, ``STREAM_ERR``; a new run
                                               starts once corrected
   ``DEPLOY`` changed while cells are queued   they are sent with the new deployment's routing
                                               byte; a fabric destination above 3 then reaches
                                               the 4x4 element's port ``dest mod 4`` (a
                                               misroute at the checker): stop and drain first
   settings written during a run               used from the next draw frame with
                                               ``t0 >= w``; ``LIMIT`` and ``SEED`` at the next
                                               start only
   frame starts fewer than four edges apart    only the first is a draw frame; every one counts
                                               for the frame number and the transmitters
   ``frame_start`` held high                   a frame start at every edge; a draw frame every
                                               fourth edge; with ``LAUNCH`` 2 or more the
                                               transmitters launch nothing until it falls;
                                               with ``LAUNCH`` 1 every frame start is a load
                                               edge, so a cell launched at one is cut by the
                                               next (retries, ``CUT``, drops at the retry
                                               limit), as for frames too short
   frames too short for a cell                 the transmitters cut the cells (retries,
                                               ``CUT``); the frame number still counts
   a cell with no retry limit never            resent in every frame until acknowledged or
   acknowledged                                reset: a cell once drawn is never withdrawn
   ``K >= M``; ``K = 0``                       a cell in every eligible frame; none
   ``LOAD_PROB = 0``; ``PRIO_PROB = 0``        no cell; never high priority
   counter at 0xFFFFFFFF                       stays until cleared
   unmapped or unaligned address, write to a   ``PSLVERR``, no effect, ``PRDATA`` 0
   read-only register
   =========================================== ================================================

11. Microarchitecture
=====================

.. table:: Units

   ===================== ======================================================================
   unit                  function
   ===================== ======================================================================
   ``ucs_tgn_regs``      APB3 slave (input flops, decode stage, read stage), common and stream
                         registers, status, ``STREAM_DONE`` and ``STREAM_ERR``, irq
   ``ucs_tgn_frame``     frame counter, draw frames (the three-edge hold-off)
   ``ucs_tgn_stream``    one stream: the units below and its ``ucs_lnk_tx``
   ``ucs_tgn_draw``      settings of the draw frame, stream error, run start, LFSR (three
                         ``ucs_lib_prbs31`` steps), load pattern, destination and priority,
                         cells left, push or skip
   ``ucs_tgn_queue``     the two-cell queue, the offer, first-launch detection, the head's
                         ``seq`` and ``frame``; the flow sequence store (a 16-word by 16-bit
                         ``ucs_lib_ram_sp`` and 16 valid bits)
   ``ucs_tgn_synth``     request register, byte multiplexer, PRBS register (one
                         ``ucs_lib_prbs31`` step a request)
   ``ucs_tgn_counters``  the five saturating counters and the status events
   ===================== ======================================================================

Flow sequence store. Each stream owns 16 flows, one per destination, so its store is 16
words of 16 bits. All streams launch at the same ``ta`` (one ``LAUNCH`` for the whole
fabric) and need their numbers within four edges, so one store shared by the streams would
need 16 reads in four cycles: each stream has its own. At the first launch the stream
reads the entry at ``ta`` (read data at ``ta + 1``), registers ``seq`` at ``ta + 1`` and
writes ``seq + 1`` at ``ta + 2``; nothing else uses the port, and the next first launch is
a frame later. The RAM is not reset; a valid bit per entry, reset to 0, makes an unwritten
entry read as 0. At 256 bits a store stays flops in the layout (the wrapper maps only
arrays over 4,096 bits to macros).

Pipeline depth. Each stage holds at most one 8-bit compare, an 8 by 5-bit product, a
popcount of 16 bits or a 5-bit add: the random destination is ``n = (u_dest * P) >> 8`` at
``t0 + 3`` (with ``P`` and the mask's nibble offsets from ``t0 + 2``) and a one-hot match of
``n`` against the mask's prefix counts at ``t0 + 4``. The counters are one 32-bit increment
with its saturation test per edge. The read multiplexer is split at the decode register.

12. Bound checkers
==================

``rtl/checkers/ucs_tgen_bind.sv`` binds the generator's checkers;
``rtl/checkers/tgen_checkers.f`` lists them with the fabric-link and library checkers (the
transmitter's own checker, with its user-side hold rule, runs on every stream) and the APB3
protocol checker. They read the units' ports and assert:

.. table:: Checker assertions

   ============================= ================================================================
   checker                       asserts
   ============================= ================================================================
   ``ucs_tgn_stream_chk``        the held offer: from each launch to its result ``cell_valid``
                                 high and the fields unchanged, and a retried head offered
                                 unchanged until its resend; at most one launch between two frame
                                 starts; no pop without a result and a result only for a launched
                                 head; a first launch only from a head not yet launched; the
                                 sequence number of each flow one more than the flow's last
                                 (the checker's own copy of the 16 flows); a resend's ``seq`` and
                                 ``frame`` equal to the first launch's; the ``frame`` of a first
                                 launch equal to the checker's own count of frame starts; every
                                 requested byte equal to the checker's own computation of section
                                 2.2 (header, numbers, bit-serial PRBS-31); the queue never above
                                 two cells; each counter stepped by its own pulse, saturating,
                                 and a clear leaving only that edge's pulse; ``S_LAUNCHED -
                                 S_DELIVERED - S_DROPS`` equal to the in-flight flag while no
                                 counter has been cleared since reset or has saturated
   ``ucs_tgn_draw_chk``          due cells only at ``t0 + 3`` of a draw frame, so pushes only
                                 at ``t0 + 4``; no push while the stream is off or exhausted;
                                 cells left never below 0 and lowered by each push, the
                                 exhausted flag equal to a limited run with none left; a pushed
                                 destination inside the mask (``INCR``, ``RANDOM``), the
                                 checker's own rank-th set bit (``RANDOM``), equal to ``DEST``
                                 (``FIXED``) and below 4 in the 4x4 deployment
   ``ucs_apb_chk``               the APB3 protocol on the top's slave port
   ============================= ================================================================

None of them checks across a reset, not even a pulse that falls and rises between two edges.

13. Checks
==========

``ucs_tgen`` is a lint and elaboration top of ``tests/cases/tgen.configs`` (``make
lint.verilator.top.ucs_tgen lint.slang.top.ucs_tgen elab.top.ucs_tgen``): Verilator
``-Wall``, slang and Yosys with no latch, loop, undriven or multiply driven net, at the
default ``NUM_LINKS`` of 16 and, as ``ucs_tgen@links4`` and ``ucs_tgen@links1``, at 4 and 1. The block's reference model and benches (``make test-tgen``)
are written from this document alone, independently of the RTL.

Synthesis and floorplan with the stock flow on ASAP7 at 500 MHz (``make synth-tgen``,
``flow/tgen/``), ``NUM_LINKS`` 16: 87,980 cells, 13,065 um2; worst setup slack +334 ps at
the slow corner and +657 ps at the fast one, on the ``frame_start`` input into a
transmitter; worst hold slack +67 ps and +31 ps. These are synthesis figures on the
floorplan, without wire parasitics; the block has not been placed and routed.

14. Verification plan
=====================

The model and the bench (``tb/tgen/``) were written from this specification alone,
independently of the RTL; they read the top's pins, never the RTL, for expected
values. The model carries the fabric-link transmitter's own reference model for each
stream.

.. table:: What is checked, and by which make target

   ============================================================ ======================
   check                                                        target
   ============================================================ ======================
   edge-by-edge model: every link byte, ``pready`` and ``irq``  ``make test-tgen``
   at every edge, every APB answer, at ``NUM_LINKS`` 16, 4
   and 1
   the test cell builder against both worked examples of        ``make test-tgen``
   section 2.4, and the second example on the link pins
   register map: reset values, field masks, read-only,          ``make test-tgen``
   unmapped and unaligned addresses, W1C, WC, ``CLEAR``
   every destination, priority and load mode; count limits,     ``make test-tgen``
   ``DONE`` and irq, a second run; negative acknowledgements,
   retry limit and drops; ``RUN`` and ``ENABLE`` toggled,
   settings and clears while running
   bad frames: cuts by short frames, ``frame_start`` held       ``make test-tgen``
   high, frame starts fewer than four edges apart
   both deployments; invalid link settings and every stream     ``make test-tgen``
   error, then corrected; resets in operation; random runs
   from random power-up state
   deliberate test bugs on copies (the model's first-launch     ``make test-tgen``
   frame, reads one edge early; the RTL's incrementing
   pointer) caught
   bound checkers (section 12) in every run                     ``make test-tgen``
   lint and elaboration; synthesis at 500 MHz (section 13)      ``make lint``, ``make
                                                                elab``, ``make
                                                                synth-tgen``
   ============================================================ ======================

Counter saturation and the sequence and frame numbers across their wrap, out of reach by
counting (2^32 events, 2^16 cells of one flow, 2^32 frames), are checked by depositing the
counters, the frame counter and the flows just below their limits (``make test-tgen``: the
``saturate`` and ``wrap`` tests, and a deliberate test bug on a copy of the RTL with the
retries counter wrapping, which they catch). The stream checker keeps its own copies of the
frame count and the flows, which a deposit cannot reach, so it is paused for the ``wrap``
runs; the model checks every link byte there. Not checked: a reset during an APB transfer,
and the block after placement and routing. The bring-up system bench with the 16x16 fabric and the
traffic checker is a system bench of its own, not part of this block's target.

15. Assumptions
===============

.. table:: Choices this specification makes

   ==== ============================================================ ============================================
   id   choice                                                       reason
   ==== ============================================================ ============================================
   G1   sequence numbers are assigned at a cell's first launch       a drawn cell is always sent, but a number
                                                                     fixed at launch keeps each flow's numbers
                                                                     consecutive on the link in every case
   G2   a queue of two cells per stream, drawn cells never           the next cell is drawn while one is in
        withdrawn                                                    flight (full load in every frame); a
                                                                     withdrawn offer could race the transmitter's
                                                                     offer sample
   G3   draws at frame starts, four edges of pipeline, and frame     the random destination needs a product and
        starts closer than four edges draw nothing                   a rank select, too deep for one stage; the
                                                                     state of one draw is complete before the next
   G4   the LFSR is the PRBS-31 register, three byte steps per       one definition shared with the payload, and a
        eligible frame, draws taken whether used or not              stream's draws depend on its seed and its
                                                                     eligible frames only
   G5   random destination ``n = floor(u * P / 256)``, the           uniform over the mask within 1/256, for any
        ``n``-th set bit                                             mask, in a fixed number of cycles
   G6   8-bit probabilities, ``x / 256``                             fine enough for bring-up loads; certainty is
                                                                     the fixed or pattern mode
   G7   destinations outside the 4x4 element's ports are stream      a truncated destination would send cells
        errors                                                       whose header and route disagree
   G8   ``SEED = 0`` is a stream error                               a zero LFSR never leaves zero
   G9   the frame counter wraps and cannot be cleared                it is the frame numbering shared with the
                                                                     checker (section 5.3)
   G10  the flow sequence numbers are not readable                   the checker reports them; reading them would
                                                                     need a memory port for software beside the
                                                                     datapath
   G11  source port = stream index                                   stream ``k`` drives fabric input ``k``
   ==== ============================================================ ============================================
