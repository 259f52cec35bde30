====================================================
ucalegon-switch: output port controller (ucs_opc)
====================================================

:Scope: ``ucs_opc``, the output port controller of one switch port: the fabric-link
        receiver, the acknowledgement that promises queue space, the output queue in a
        one-port RAM, HEC generation, the crossing to the line clock and a UTOPIA Level 1
        transmit interface, with its APB3 registers.
:Related: the fabric link specification (ucalegon-switch: fabric cell, link protocol,
          transmitter and receiver), sections "Fabric cell", "Link timing" and
          "ucs_lnk_rx: fabric-link receiver"; the library specification (ucalegon-switch:
          library cells of the companion blocks), sections "ucs_lib_async_fifo",
          "Clock-domain crossing" and "ucs_lib_crc8"; the element specification,
          sections "Frame timing", "The 16x16 fabric" and "Integration".
:Reference: ITU-T Recommendation I.432, section "Header error control"; ATM Forum
            af-phy-0017.000, UTOPIA Level 1, version 2.01 (transmit interface, cell-level
            handshake).

.. contents::
   :local:
   :depth: 1

1. Overview
===========

::

                       clk domain                                          line_clk domain
   +---------------------------------------------------------------------+ +-----------------+
   |                                                                     | |                 |
   | data_in  +-----------+  bytes  +---------+  word   +-------------+  | |                 |
   |--------->| ucs_lnk_rx|-------->| writer  |-------->|  RAM port   |  | |                 |
   |          | (framing, |  tag,   | (words, |  write  |  (writes    |  | |                 |
   | frame_   |  CRC,     | results | slot)   |         |   first)    |  | |                 |
   | start -->|  level)   |         +---------+         | ucs_lib_    |  | |                 |
   |          |           |              ^              | ram_sp      |  | |                 |
   | ack_from_|           | take, frame, | commit       | SLOTS x 16  |  | |                 |
   |<---------|           | results      |              | x 32 bits   |  | |                 |
   | output   +-----------+       +------+------+       +-------------+  | |                 |
   |             ^ ack_next      | ack and      |              | read     | |  +-----------+  |
   |             +---------------| promises,    |       +-------------+  | |  | UTOPIA    |  |
   |                             | FILL, PROM   |<------| reader, HEC |  | |  | transmit  |--> utx_data,
   |                             +--------------+ free  | word packer |  | |  | (ATM side)|--> utx_soc,
   |                                                    +-------------+  | |  |           |--> utx_enb_n
   |                                                           | 35 bits | |  |           |<-- utx_clav
   |   APB3 <--> +-----------+  counters, status, irq          v         | |  +-----------+  |
   |             | registers |<----------------------- ucs_lib_async_fifo ------>  ^        |
   |   irq <---- +-----------+<----- cells sent (Gray count, ucs_lib_sync) <--------+        |
   +---------------------------------------------------------------------+ +-----------------+

The OPC takes the fabric cells of one fabric output link, keeps each one that arrives in a
frame for which it promised space and whose link CRC is correct, and sends the kept cells,
in order, as 53-octet ATM cells with a regenerated HEC on a UTOPIA Level 1 transmit
interface. It never loses a cell it has accepted: the acknowledgement level that the
element passes back to the transmitter is positive only while a queue slot is reserved for
the frame's cell, so a cell that finds no room is retried by its transmitter, not dropped.

.. table:: Parameter of ``ucs_opc``

   ================ ==================== ========= ==============================================
   parameter        values               default   meaning
   ================ ==================== ========= ==============================================
   ``QUEUE_SLOTS``  2 .. 64, power of    16        cells the output queue holds; the RAM is
                    two                            ``QUEUE_SLOTS * 16`` words of 32 bits
   ================ ==================== ========= ==============================================

At the default the queue RAM is 256 x 32 bits (8,192 bits), one ASAP7 ``fakeram7_256x32``
macro in the layout. A queue of 16 cells covers 16 frames of output contention (about 2 us
at 500 MHz); the line takes a cell every 530 ns at 100 MHz, so the queue drains four times
slower than the fabric can fill it (architecture of the companion blocks, "Clocks").

2. Conventions
==============

As in the fabric link specification: every signal is sampled at rising edges of its clock;
``x(t)`` is the value at edge ``t``; a flop that loads at edge ``t`` shows its new value at
edge ``t + 1``; intervals are half open. Edges of ``clk`` and of ``line_clk`` have no common
numbering: where a latency crosses, ``R1`` is the first ``line_clk`` edge after a ``clk``
edge and ``C1`` the first ``clk`` edge after a ``line_clk`` edge (library specification,
"Conventions"); in silicon each crossing may take one edge more. ``b``, ``b'``, ``c`` (the
edge of a cell's tag on the link) and the receiver's pins are those of the fabric link
specification, section 7.

3. Pins
=======

Every output is driven from a flop except ``irq`` (an AND-OR of two registers) and
``ack_from_output`` (the receiver's flop). Every input goes into a flop or a short decode
in front of one, except ``frame_start``, which enters the receiver's frame logic directly
(fabric link specification, section 7.1).

.. table:: ``ucs_opc`` pins

   ===================== ===== ======= ======= ==========================================================
   pin                   dir   width   reset   meaning
   ===================== ===== ======= ======= ==========================================================
   ``clk``               in    1       --      switch clock (500 MHz), rising edge
   ``rst_n``             in    1       --      ``clk`` domain reset, active low, asserted
                                               asynchronously, released synchronously to
                                               ``clk``; may be asserted alone (section 9)
   ``frame_start``       in    1       --      the fabric's external frame start ``t0``
   ``data_in``           in    8       --      the fabric output link of this port
   ``ack_from_output``   out   1       0       the acknowledgement level, to the element's
                                               ``ack_from_output`` pin of this link
   ``psel``              in    1       --      APB3 select
   ``penable``           in    1       --      APB3 enable
   ``pwrite``            in    1       --      APB3 write
   ``paddr``             in    12      --      APB3 byte address
   ``pwdata``            in    32      --      APB3 write data
   ``prdata``            out   32      0       APB3 read data
   ``pready``            out   1       0       APB3 ready; 0 outside an access phase
   ``pslverr``           out   1       0       APB3 error, valid when ``pready`` is high
   ``irq``               out   1       0       interrupt, ``STATUS & IRQ_EN`` non-zero
   ``line_clk``          in    1       --      UTOPIA transmit clock (100 MHz), rising edge; the
                                               integrator drives the PHY's TxClk from it
   ``line_rst_n``        in    1       --      ``line_clk`` domain reset (the PHY's), active
                                               low, asserted asynchronously, released
                                               synchronously to ``line_clk``; may be asserted
                                               alone (section 9)
   ``utx_data``          out   8       0x00    UTOPIA TxData; 0x00 while ``utx_enb_n`` is high
   ``utx_soc``           out   1       0       UTOPIA TxSOC, high with octet 1 of a cell
   ``utx_enb_n``         out   1       1       UTOPIA TxEnb*, low while a cell's octet is on
                                               ``utx_data``
   ``utx_clav``          in    1       --      UTOPIA TxClav from the PHY: room for a whole cell
   ===================== ===== ======= ======= ==========================================================

4. Receiving from the fabric link
=================================

4.1 Framing
-----------

The OPC's ``ucs_lnk_rx`` frames the link as the fabric link specification, section 7,
says: the receiver's frame ``[b, b')`` with ``b = t0 + RX_OFFSET``, the delivery window
``[b + 3, b')``, one cell per frame from its tag, 52 header and payload bytes and the CRC
byte, truncation at the next boundary, stray bytes. ``RX_OFFSET`` comes from
``CTRL.RX_OFFSET``; 0 there selects the deployment's default:

.. table:: Receive offset and delivery windows

   =================================== ============================= ============================
   figure                              4x4 element (``DEPLOY = 0``)  16x16 fabric (``DEPLOY = 1``)
   =================================== ============================= ============================
   ``RX_OFFSET`` for ``CTRL`` field 0  3                             11
   receiver frame                      ``[t0 + 3, t0' + 3)``         ``[t0 + 11, t0' + 11)``
   delivery window                     ``[b + 3, b')``               ``[b + 3, b')``
   tag at the default ``LAUNCH``       ``ta + 5 = b + 3``            ``ta + 8 = b + 3``
   element's delivery interval         ``[ta + 5, te + 3)``          ``[ta + 8, te + 6)``
   =================================== ============================= ============================

A ``CTRL.RX_OFFSET`` outside 2 .. 56 (1 or 57 .. 255) is invalid: ``STATUS.CFG_ERR`` is set
while the receiver reports it, and every frame started meanwhile is an *off* frame that
receives nothing and has a negative acknowledgement (fabric link specification, section
7.3). A change of the offset acts at the next frame start. The frame that spans a change is
longer or shorter than ``L``; software disables the port (``CTRL.EN = 0``) for two frames
before it changes ``RX_OFFSET`` or ``DEPLOY`` and enables it again afterwards, so that no
promise spans a change.

4.2 Acknowledgement contract
----------------------------

The receiver takes ``ack_next`` at its take edge ``b - 1`` and holds it on
``ack_from_output`` over ``[b, b')``: the level changes only at the receiver's fixed point
``b``. The OPC drives, at every edge ``t``::

   ack_next(t) = CTRL.EN and (FILL + PROM < QUEUE_SLOTS)

with ``CTRL.EN``, ``FILL`` (cells stored) and ``PROM`` (slots promised) as after edge
``t - 1``. So the level is positive while the queue can take one more cell beyond those
already stored and promised, and negative while the port is disabled by control or the
queue is full. A positive level is a promise: the slot is reserved at the take edge and
stays reserved until the frame's cell is stored or the frame turns out to have no
storable cell.

*Why every transmitter sees the level of its own frame.* The transmitter of the cell
samples ``ack_to_input`` once, ``ACK`` edges after its routing byte; the element passes
``ack_from_output`` two (4x4 element) or four (fabric) edges later. The fabric link
specification, section 5.2, shows that with the receiver at its default offset this
sample falls ``h`` edges into the hold ``[b, b')`` of the frame in which the cell is
delivered, with ``1 <= h <= L - 11`` (4x4 element) or ``1 <= h <= L - 16`` (fabric) for
every valid transmitter setting, and 28 edges in at the defaults. The transmitter and the
OPC therefore act on the same level: a positive one means the cell is stored, a negative
one that it is retried.

4.3 Promises and their release
------------------------------

``PROM`` counts frames whose level was positive and whose outcome is not yet known. Each
take is followed by exactly one boundary ``b`` and its ``lnk_rx_frame`` pulse at ``b + 2``,
three edges after the take; every cell start of a frame lies between its pulse and the
next, and every result of a frame at or before the next pulse (fabric link specification,
section 7.2). The OPC keeps, for the frame whose outputs it currently sees, whether it was
promised (*current promise*) and whether a cell started in it. At each ``clk`` edge, in
this order:

1. **Result.** ``lnk_rx_cell_good`` in a promised frame: the cell is *accepted*: its slot is
   committed (``FILL + 1``) and the promise ends (``PROM - 1``). ``lnk_rx_cell_good`` in a
   frame that was not promised: the cell is *refused* and discarded; its transmitter saw the
   negative level and retries it. ``lnk_rx_cell_crc_err`` or ``lnk_rx_cell_trunc`` in a
   promised frame: the cell is discarded and the promise ends (``PROM - 1``); in a frame
   that was not promised, only discarded.
2. **Frame pulse.** ``lnk_rx_frame``: if the ending frame was promised and no cell started
   in it, the promise ends (``PROM - 1``). The new current promise is the take of three
   edges before (positive level taken), and no cell has started in the new frame.
3. **Cell start.** ``lnk_rx_cell_start`` marks that a cell started in the current frame.
4. **Take.** ``lnk_rx_ack_take`` with ``ack_next = 1``: ``PROM + 1``. With ``ack_next = 0``
   while ``CTRL.EN = 1``: ``STATUS.FULL`` is set.
5. **Free.** The reader's last RAM read of the oldest stored cell (section 5.3):
   ``FILL - 1``.

``ack_next`` of the take is computed from the values before the edge, so the changes of
that edge do not act on it. A commit moves one unit from ``PROM`` to ``FILL`` and so leaves
the sum unchanged; a release or a free only lowers it; a take raises it by one only when
it was below ``QUEUE_SLOTS``. Hence ``FILL + PROM <= QUEUE_SLOTS`` always, and a cell
arriving in a promised frame always has a free slot. ``PROM`` is at most 2 in ordinary
framing (the frame whose cell is arriving, the next one taken at ``b' - 1``); with frame
starts at every edge and ``RX_OFFSET = 2`` it can reach ``QUEUE_SLOTS``, still bounded by
the sum.

A cell that the transmitter counts as delivered is lost only if the receiver finds it
corrupted or truncated in a promised frame: it is then dropped and counted (``CRC_ERR``,
``TRUNC``), as the fabric link specification, section 5.2, allows.

4.4 Storing a cell
------------------

The queue is a circle of ``QUEUE_SLOTS`` slots of 64 bytes, 16 words of 32 bits, in one
``ucs_lib_ram_sp`` of ``QUEUE_SLOTS * 16`` words. Slot ``s`` word ``w`` is at address
``16 s + w``:

.. table:: Slot layout

   ======== ====================================================================
   word     content
   ======== ====================================================================
   0        header octets 1 .. 4 (link bytes 4 .. 7), octet 1 in bits 31:24
   1 .. 12  payload octets ``4(w-1) .. 4(w-1)+3``, the first in bits 31:24
   13 .. 15 unused
   ======== ====================================================================

The writer stores the cell of a promised frame in the slot after the stored ones,
``(RD_SLOT + FILL) mod QUEUE_SLOTS``. It collects ``lnk_rx_byte`` four at a time; at the
edge at which byte ``k`` with ``k mod 4 = 3`` is on ``lnk_rx_byte`` (edge ``c + 3 + k``) it
registers the word ``k / 4``, and the RAM writes it at the next edge. Word 12, the last,
is written at ``c + 55``, the edge of the result, and the commit of that edge makes the
slot visible to the reader from ``c + 56``. A cell of a frame that was not promised is not
written; a discarded cell leaves its words in the slot, which the next promised cell
overwrites. The tag's source and priority are not stored: the header carries what the
line needs.

5. Output queue and RAM bandwidth
=================================

5.1 RAM port
------------

The RAM has one port. At each edge it does at most one access: the writer's registered
word if there is one (the link gives no back-pressure, so the write goes first), otherwise
the reader's read if it wants one. The reader waits one edge when it meets a write.

.. table:: Port use, worst case

   ================================ ======================================== =============
   user                             demand                                   share of edges
   ================================ ======================================== =============
   link writer                      13 words per frame of at least 57 edges, 23%
                                    never two in four edges
   reader, its own limit            one read per three edges (section 5.3)   33%
   reader, line at 100 MHz          13 reads per cell every 265 edges        5%
   reader, line at ``clk / 2``      13 reads per cell every 106 edges        12%
   APB                              none: the RAM is not visible to software 0
   ================================ ======================================== =============

Writes take at most a quarter of the edges and are never adjacent, so the reader loses at
most one edge per word it reads and always gets its read within two edges. The reader
needs at most 14 of its steps (13 words and the last octet) of at most four edges each,
56 edges per cell, while the line needs 53 line periods per cell, 106 ``clk`` edges even at
the fastest supported line clock (section 7.3): the queue side stays ahead of the line.

5.2 Queue state
---------------

``RD_SLOT`` is the slot of the oldest stored cell, ``FILL`` the number of stored cells (0 ..
``QUEUE_SLOTS``), ``PROM`` the promised slots (section 4.3). A slot is stored from its
commit until the reader has issued the RAM read of its word 12; then ``FILL`` falls and
``RD_SLOT`` moves on, although the cell's last octets are still in the reader, the FIFO and
the UTOPIA transmitter. ``HWM``, the high-water mark, is after each edge the largest
``FILL`` since reset or since it was cleared (a clear at an edge restarts it from ``FILL``
after that edge), so ``HWM >= FILL``.

5.3 Reader, HEC and word packing
--------------------------------

The reader turns each stored cell into 14 words of the line-side FIFO, each 35 bits:

.. table:: FIFO word

   ========= ======= ==============================================================
   bits      name    meaning
   ========= ======= ==============================================================
   34        SOC     the word holds octet 1 of a cell
   33:32     LAST    index of the word's last octet: 3 (four octets) or 0 (one)
   31:0      DATA    octets, the first in bits 31:24; unused octets 0x00
   ========= ======= ==============================================================

.. table:: A cell as FIFO words (``Hn`` header octet ``n``, ``Pk`` payload octet ``k``)

   ========= ========================== =====================================
   word      octets                     from
   ========= ========================== =====================================
   0         H1 H2 H3 H4, SOC           RAM word 0
   1         HEC P0 P1 P2               HEC, RAM word 1 bits 31:8
   2 .. 12   P(4j-5) .. P(4j-2)         RAM word ``j-1`` bits 7:0, RAM word
                                        ``j`` bits 31:8 (``j`` the word number)
   13        P47, ``LAST = 0``          RAM word 12 bits 7:0
   ========= ========================== =====================================

*HEC.* ``HEC = crc ^ 0x55`` where ``crc`` is ``ucs_lib_crc8`` stepped from 0x00 over header
octets 1 to 4 in order (I.432, "Header error control"; library specification, "Uses"):
two steps per stage in two stages from the registered header word. The header itself goes
out exactly as the link carried it; the OPC changes no header bit.

*Reader pipeline.* The reader reads RAM word ``w`` of slot ``RD_SLOT`` at edge ``e`` when
``FILL > 0``, the crossing is out of reset (section 6.1), no write takes the port at
``e``, no earlier read is in its pipeline and its output register is empty or being
written into the FIFO at ``e``; the word is registered at
``e + 1``, packed into the output register at ``e + 2`` and written into the FIFO from
``e + 3``, as soon as the FIFO is not full. So a read and the FIFO write of the previous
word share an edge, and an unhindered cell takes three edges per word. The read of word 12
frees the slot (section 4.3, step 5); the last word, octet 53, is packed from the register
of word 12 one step later. The reader then goes on to the next stored cell without a gap.

*When a slot is freed.* The read of word 12 shares its edge with the FIFO write of word 11,
so its edge depends on the line side. With the FIFO free, a cell's reads follow at three
edges each from its first read (one edge more for each link write they meet): word 12 is
read 36 edges after word 0. With the FIFO full, word 11 waits until the line side has taken
word 7 of the same cell, at the line edge at which it loads octet 32 (octet 32 on the bus at
the next line edge); then the FIFO's full flag falls at ``clk`` edge ``C1 + 3`` (``C1`` the
first ``clk`` edge after that line edge; library specification, "Latencies"), and word 11 is
written and word 12 read at that edge, unless a link write takes it (then one edge later).
In silicon ``C1`` may be one edge later. A bench that cannot model the line side to the edge
treats ``ack_next`` at a take as known only when ``FILL + PROM`` is decided for every edge in
that interval.

5.4 Latencies a bench may rely on
---------------------------------

.. table:: Fixed latencies (ideal simulation; each ``R1`` may be one edge later in silicon)

   ========================================== ==============================================
   event                                      at
   ========================================== ==============================================
   a promise: take with ``ack_next = 1``      ``ack_from_output`` high over ``[b, b')``
   header or payload byte ``k`` on the link   its word ``k / 4`` written into the RAM at
   at ``c + 1 + k``, ``k mod 4 = 3``          edge ``c + 4 + k``
   CRC byte on the link at ``c + 53``         result and commit at ``c + 55``, ``FILL``
                                              after ``c + 55``
   commit at ``g = c + 55``, reader idle,     the cell's first FIFO word written at
   no write at ``g + 1``                      ``clk`` edge ``g + 4``
   first FIFO word written at ``clk`` edge    octet 1 on ``utx_data`` with ``utx_soc`` at
   ``W``, line idle, ``utx_clav`` high at     ``line_clk`` edge ``R1 + 4`` (``R1`` the
   ``R1 + 2``                                 first line edge after ``W``)
   octet 1 of a cell at line edge ``s``       octet ``n`` at ``s + n - 1``, ``n = 1 .. 53``
   octet 53 at line edge ``s + 52``, next     octet 1 of the next cell at ``s + 53`` if its
   cell's first word at the FIFO head at      first FIFO word is at the head at ``s + 52``
   ``s + 52``                                 and ``utx_clav`` was high at ``s + 51``
   ========================================== ==============================================

From the CRC byte on the link at ``clk`` edge ``c + 53`` to the first UTOPIA octet, with
an empty queue, an idle reader and line side and a PHY with room: octet 1 at line edge
``R1 + 4``, ``R1`` the first ``line_clk`` edge after ``clk`` edge ``c + 59``; about 6 ``clk``
periods plus four to five line periods (50 to 60 ns at 100 MHz).

6. The crossing to ``line_clk``
===============================

The only words that cross are the FIFO words of section 5.3, through one
``ucs_lib_async_fifo`` (``WIDTH = 35``, ``DEPTH = 4``, ``SYNC_STAGES = 2``), written in the
``clk`` domain, read in the ``line_clk`` domain; and the count of cells sent, a 4-bit Gray
code in the ``line_clk`` domain, through one ``ucs_lib_sync`` (``WIDTH = 4``) into the
``clk`` domain (section 8.3); and the two resets, through four one-bit ``ucs_lib_sync``
(section 6.1). Nothing else crosses, apart from the asynchronous assertion of the crossing
resets (section 6.1), which clears flops of the other domain without a synchronizer; the
crossing constraints are the library specification's, section 4.

The FIFO is sized by the UTOPIA side, which takes one word per four line periods and must
never find the FIFO empty inside a cell. The reader writes words at most one ``clk`` edge
apart at the start of a cell and keeps the FIFO full after that. A cell starts on the line
only when its first word is at the FIFO head, four line edges of octets before the next
word is needed: word 1 was written three ``clk`` edges after word 0 and is at the read side
at most ``S + 3`` line periods after its write in silicon (library specification,
"Latencies"), while the UTOPIA side needs it four periods after word 0 became visible
there, which itself took at least ``S + 1`` periods: ``3 T_clk + 5 T_line <= 7 T_line``
holds for every ``T_clk <= 2 T_line / 3``. Later words have more margin at every step, and
with the FIFO full a freed slot is refilled within ``S + 3`` ``clk`` periods plus three
``clk`` edges, far inside the four line periods a word lasts.

6.1 The crossing reset
----------------------

The resets also cross, each through a ``ucs_lib_sync`` used as a reset synchronizer
(``WIDTH = 1``, ``sync_in`` tied high, ``STAGES = S = 2``; library specification, section
2) or as a synchronizer of such a synchronizer's output. Each synchronizer whose output
clears other flops is followed by one flop on the same clear (so that the library cell's
stages are never both data and a clear), and every internal reset is asserted as stated
below and released synchronously to the clock of the flops it clears:

.. table:: Internal resets (ideal simulation; each edge may be one later in silicon)

   ================= ======== ============================== ================================
   reset             clock    falls                          high from
   ================= ======== ============================== ================================
   ``xrst_lrst_n``   ``clk``  with ``line_rst_n``, at once   the ``S``-th ``clk`` edge after
                                                             ``line_rst_n`` rises
   ``xrst_clk_n``    ``clk``  with ``rst_n``, at once; or    the ``(S + 1)``-th ``clk`` edge
                              after ``clk`` edge ``C1 + S``  after both ``rst_n`` and
                              when ``line_rst_n`` falls (a   ``xrst_lrst_n`` are high: the
                              synchronous assertion)         ``(2S + 1)``-th after
                                                             ``line_rst_n`` rises, the
                                                             ``(S + 1)``-th after ``rst_n``
                                                             rises
   ``xrst_line_n``   line     with ``line_rst_n`` or         the ``(S + 1)``-th line edge
                              ``xrst_clk_n``, at once        after both ``line_rst_n`` and
                                                             ``xrst_clk_n`` are high
   ``utx_crst_n``    line     with ``rst_n``, at once        the ``(S + 1)``-th line edge
                                                             after ``rst_n`` rises
   ================= ======== ============================== ================================

"High from edge ``k``" means that the flops it clears act from edge ``k + 1`` on.
``xrst_clk_n`` clears the FIFO's write side and the reader, ``xrst_line_n`` the FIFO's read
side and the transmitter's *from the FIFO* flag, ``utx_crst_n`` the Gray count of cells
sent (section 9.1). Why each is built so:

* **The FIFO's two sides are always reset together.** ``xrst_line_n`` falls whenever
  ``xrst_clk_n`` does and rises only ``S`` line edges after it, so its low interval covers
  that of the write side; the FIFO never sees one side reset alone (library specification,
  section 3, "Reset"). A ``clk`` reset takes the read side into reset at once, before the
  write pointer's jump to 0 can reach the read logic through its ``S``-stage synchronizer.
* **A line reset reaches the ``clk`` domain synchronously.** ``xrst_clk_n`` falls after a
  ``clk`` edge, so ``FILL``, ``RD_SLOT`` and the RAM port, which survive a line reset, never
  sample a reader that is being cleared. The write side runs on for ``S + 1`` edges while the
  read side is already in reset; whatever it computes meanwhile is cleared with it, and the
  reader can free at most the slot of the cell that is on the line (section 9.2).
* **The count of cells sent is not on the crossing reset.** It is cleared only with
  ``rst_n``, on both sides at once, so a step in flight when the line is reset is still
  counted; a ``clk`` reset clears ``TX_CELLS`` anyway.

After a reset of both domains the reader may issue its first read from the second ``clk``
edge after ``xrst_clk_n`` rises and the FIFO's read side acts from the line edge after
``xrst_line_n`` rises: at most ``2S + 3`` ``clk`` edges plus ``S + 2`` line edges after
the later of the two releases. No
cell can be stored that soon after a ``clk`` reset (the port is disabled by
``CTRL.EN = 0``), so this adds nothing to the latencies of section 5.4; after a line reset
alone it is the delay before the reader restarts.

7. UTOPIA Level 1 transmit
==========================

7.1 Interface
-------------

The OPC is the ATM-layer side of a UTOPIA Level 1 transmit interface, 8 bits, cell-level
handshake: it drives TxData (``utx_data``), TxSOC (``utx_soc``) and TxEnb* (``utx_enb_n``);
the PHY drives TxClav (``utx_clav``), high when it can take a whole cell. It sends each
cell as 53 octets on consecutive edges with ``utx_enb_n`` low, octet 1 with ``utx_soc``
high, and the next cell directly after the 53rd octet while the PHY signals room, with no
gap inside a cell and none between cells whose first FIFO word is ready.

``utx_clav`` goes into an input flop. At a ``line_clk`` edge ``e`` at which no cell is in
progress or the 53rd octet of one is on the bus, the OPC starts a cell when the FIFO head
is a word with ``SOC`` and the input flop shows ``utx_clav`` high, that is
``utx_clav(e - 1) = 1``: octet 1 is on the bus at ``e + 1``. A cell once started is sent to
its end whatever ``utx_clav`` does. The FIFO word at the head is taken when its last octet
goes on the bus. Inside a cell the transmitter loads an octet at every edge: the FIFO is
never empty inside a cell within the supported clock ratio (section 6), and a cell is never
paused. Should the FIFO run empty inside a cell sent from it all the same (a clock ratio
outside section 7.3), the transmitter pauses, ``utx_enb_n`` high, until the next word
arrives, instead of repeating a stale octet; the bound checker reports such an underrun.
Its octets come from the FIFO while its *from the FIFO* flag is set;
the flag is set when the cell starts and cleared by the crossing reset, after which the
rest of the cell is sent as 0x00 octets and the FIFO is not read (section 9.3). The
crossing restarts only at a cell boundary, so a head word without ``SOC`` outside a cell
cannot occur; the transmitter would discard one, and the bound checker asserts that it
never does.

::

   line edge    R1   R1+1 R1+2 R1+3 R1+4 R1+5 R1+6 ...  R1+55 R1+56 R1+57 R1+58
   FIFO empty   1    1    1    0    0    0    0    ...  0     0     0     0
   utx_clav     1    1    1    1    1    1    1    ...  1     x     x     x
   utx_enb_n    1    1    1    1    0    0    0    ...  0     0     0     0
   utx_soc      0    0    0    0    1    0    0    ...  0     0     1     0
   utx_data     .    .    .    .    H1   H2   H3   ...  P46   P47   H1'   H2'

   (a first FIFO word written at the clk edge just before R1; the next cell's first word is
   at the FIFO head at R1+56 and TxClav was high at R1+55, the edge of octet 52; its
   octet 1 follows at R1+57. With TxClav low at R1+55, utx_enb_n rises at R1+57.)

7.2 Assumptions on the standard's open points
---------------------------------------------

.. table:: UTOPIA Level 1 choices

   ==== ================================================================ ================================================
   id   choice                                                           reason
   ==== ================================================================ ================================================
   U1   TxClk is ``line_clk``, distributed by the integrator to the      UTOPIA Level 1 lets the ATM layer source TxClk;
        PHY; both sides use its rising edge                              one clock tree, no clock output pin
   U2   a cell starts only after TxClav was sampled high at the edge     the PHY's TxClav then reflects its room at least
        before the OPC loads octet 1 (TxClav high at ``e - 1`` for       two edges before the SOC edge, which any PHY
        octet 1 on the bus at ``e + 1``)                                 meets
   U3   the next cell directly after the current one is decided from     UTOPIA's cell-level handshake lets a PHY without
        TxClav sampled with octet 52 of the current cell on the bus      room for another cell deassert TxClav as late as
                                                                         four octets before the end of the current one
   U4   no pause inside a cell; once started, a cell completes           cell-level handshake: TxClav is not sampled per
        whatever TxClav does                                             octet
   U5   TxData 0x00 and TxSOC 0 while TxEnb* is high                     defined idle bus for the PHY and for benches
   U6   no TxPrty (parity) output                                        optional in UTOPIA Level 1; the HEC protects the
                                                                         header, and the payload has its own checks
   U7   one PHY, no address (no multi-PHY polling)                       multi-PHY operation is UTOPIA Level 2
   U8   53-octet cells, no user-defined octet                            the 8-bit UTOPIA Level 1 cell format
   ==== ================================================================ ================================================

7.3 Supported clock ratio
-------------------------

``line_clk`` at most half the frequency of ``clk`` (``T_line >= 2 T_clk``): at the targets
100 MHz against 500 MHz. The limit comes from the crossing margin of section 6 and from the
cell-count synchronizer, which must see every step of the line side's Gray count (one step
per 53 line periods, so any slower ``clk`` would do for that alone). At equal or faster line
clocks the FIFO could run empty inside a cell; this is a limit of this specification.

8. Registers
============

8.1 Map
-------

All registers are 32 bits at word addresses; bits not listed read 0 and ignore writes.
Access codes: RO read only (a write returns PSLVERR and changes nothing), RW read-write,
W1C write 1 to clear, CLR a counter or mark that any write clears.

.. table:: Register map

   ======= =============== ====== =========== ====================================================
   offset  name            access reset       fields
   ======= =============== ====== =========== ====================================================
   0x000   ``ID``          RO     0x1C020100  31:16 block code 0x1C02, 15:8 major 1, 7:0 minor 0
   0x004   ``CTRL``        RW     0           0 ``EN`` (accept cells), 1 ``DEPLOY`` (0 4x4
                                              element, 1 16x16 fabric), 15:8 ``RX_OFFSET``
                                              (0 = the deployment's default)
   0x008   ``STATUS``      W1C    0           0 ``CRC_ERR``, 1 ``TRUNC``, 2 ``STRAY``, 3
                                              ``REFUSED``, 4 ``CFG_ERR``, 5 ``FULL``
   0x00C   ``IRQ_EN``      RW     0           5:0, one per ``STATUS`` bit
   0x010   ``RX_STATE``    RO     3           7:0 ``RX_OFFSET`` in use (after the default
                                              select), 8 ``CFG_ERR`` level of the receiver, 9
                                              ``ACK`` (``ack_from_output``)
   0x014   ``QUEUE``       RO     see fields  7:0 ``FILL``, 15:8 ``PROM``, 23:16
                                              ``QUEUE_SLOTS``
   0x018   ``HWM``         CLR    0           7:0 high-water mark of ``FILL``
   0x020   ``RX_CELLS``    CLR    0           31:0 cells received (tags)
   0x024   ``ACCEPTED``    CLR    0           31:0 cells accepted into the queue
   0x028   ``REFUSED``     CLR    0           31:0 good cells in frames with a negative level
   0x02C   ``CRC_ERRS``    CLR    0           31:0 cells with a link CRC mismatch
   0x030   ``TRUNCATED``   CLR    0           31:0 cells cut by a frame boundary
   0x034   ``STRAY``       CLR    0           31:0 stray bytes
   0x038   ``TX_CELLS``    CLR    0           31:0 cells sent on UTOPIA
   ======= =============== ====== =========== ====================================================

Every other address, and every address that is not word aligned, returns PSLVERR and
changes nothing; so does a write to ``ID``, ``RX_STATE`` or ``QUEUE``.

8.2 Events and counters
-----------------------

Each counter is 32 bits, saturating at 0xFFFFFFFF. A write to it (any value) completing at
edge ``w`` sets it to the increment of that edge: an event at ``w`` is counted after the
clear, so no event is lost. ``HWM`` is cleared the same way (section 5.2).

.. table:: What each counter and status bit counts (``clk`` edge of the event; the register
           shows it from the next edge)

   ================= ============================================ ===============================
   counter           event, one count each                        status bit set at the same edge
   ================= ============================================ ===============================
   ``RX_CELLS``      ``lnk_rx_cell_start`` (edge ``c + 2``)       --
   ``ACCEPTED``      ``lnk_rx_cell_good`` in a promised frame     --
                     (``c + 55``)
   ``REFUSED``       ``lnk_rx_cell_good`` in a frame that was not ``REFUSED``
                     promised (``c + 55``)
   ``CRC_ERRS``      ``lnk_rx_cell_crc_err`` (``c + 55``), in any ``CRC_ERR``
                     frame
   ``TRUNCATED``     ``lnk_rx_cell_trunc`` (``b' + 2``), in any   ``TRUNC``
                     frame
   ``STRAY``         ``lnk_rx_stray``: one per stray byte, two    ``STRAY``
                     edges after it was on the link
   ``TX_CELLS``      a cell sent in full from the queue: its      --
                     octet 53 on ``utx_data`` at a line edge with
                     ``line_rst_n`` high, counted at ``clk`` edge
                     ``C1 + 2`` (``C1`` the first ``clk`` edge
                     after that line edge); never a cell cut by
                     ``line_rst_n`` or completed with 0x00
                     (section 9)
   --                ``lnk_rx_cfg_err`` high                      ``CFG_ERR``
   --                a take with ``ack_next = 0`` while           ``FULL``
                     ``CTRL.EN = 1``
   ================= ============================================ ===============================

Once every result has come in, ``RX_CELLS = ACCEPTED + REFUSED + CRC_ERRS + TRUNCATED``
(counted from the same edge, none saturated): every cell start has exactly one result. A
``STATUS`` bit set by an event stays 1 until a write of 1 to it; a set and a clear at the
same edge leave it 1. ``irq`` is high whenever ``STATUS & IRQ_EN`` is non-zero.

8.3 Cells sent
--------------

The UTOPIA side steps a 4-bit Gray counter at the line edge at which octet 53 of a cell is
on the bus, if all 53 octets came from the FIFO; the ``clk`` side synchronizes it through
``ucs_lib_sync`` and counts one cell at each edge at which the synchronized code differs
from the last one it counted. One step per 53 line periods cannot be missed at a ``clk`` at
least twice as fast.

The rule is exact across resets: a cell is counted if and only if its 53 octets all came
from the queue and its octet 53 was on ``utx_data`` at a line edge with ``line_rst_n``
high (so the PHY took it), unless ``rst_n`` is low at or after that edge before the count
(then ``TX_CELLS`` is reset anyway). The Gray counter keeps its binary value only in its
Gray code, so a line reset at the edge of a step leaves the old or the new code, both
valid; it is cleared only by ``utx_crst_n``, together with the ``clk`` side's synchronizer
(section 6.1), so no reset of one domain makes the other see a jump.

8.4 APB timing
--------------

Every transfer takes one wait state: ``pready`` is high in the second access cycle. In the
first access cycle the OPC decides PSLVERR and registers PRDATA: a read returns the
registers as they are after the edge that ends the setup cycle. A write takes effect at the
edge that completes the transfer (``pready`` high). ``CTRL`` written at edge ``w`` acts on
``ack_next`` from edge ``w + 1`` and on the receiver's ``cfg_rx_offset`` from ``w + 1`` (the
receiver's settings pipeline adds its own two edges, fabric link specification, section
7.3).

9. Reset
========

9.1 What each reset clears
--------------------------

Each domain has its own reset, and either may be asserted alone, at any time and for any
length, or together with the other with any overlap. The crossing between the two domains
(the FIFO, the reader's cell in progress and the transmitter's source of octets) has a
reset of its own, derived from both (section 6.1), so that the FIFO only ever sees both of
its sides in reset together and a reset of one domain never corrupts the other.

.. table:: State and the reset that clears it

   ================ ========================== ================================================
   reset            low when                   clears
   ================ ========================== ================================================
   ``rst_n``        ``rst_n`` low              the receiver, ``FILL``, ``PROM``, ``RD_SLOT``,
                                               the writer, ``HWM``, every register and counter
                                               of section 8, the APB slave, the cells-sent
                                               synchronizer and its last value
   ``xrst_clk_n``   ``rst_n`` low, or from     the reader pipeline (word counter, read in
                    ``clk`` edge ``C1+S+1``    flight, registered word, output word flag), the
                    after ``line_rst_n``       HEC stage flags, the FIFO's write side
                    falls
   ``xrst_line_n``  either reset low           the FIFO's read side, the transmitter's *from
                                               the FIFO* flag (section 7.1)
   ``line_rst_n``   ``line_rst_n`` low         the UTOPIA pins, the TxClav input flop, the cell
                                               in progress (octet and lane counters)
   ``utx_crst_n``   ``rst_n`` low              the Gray count of cells sent
   --               --                         not reset: RAM contents, FIFO words, data
                                               registers of the pipelines
   ================ ========================== ================================================

``S`` is ``SYNC_STAGES`` (2), ``C1`` the first ``clk`` edge after the event. The RAM, the
FIFO words and the pipelines' data registers are not reset; no output depends on them
until a cell has been written after the reset that cleared its flags.

``rst_n`` low: ``ack_from_output``, ``irq``, ``prdata``, ``pready`` and ``pslverr`` are 0 at
once; the queue is emptied and every stored cell is lost. ``line_rst_n`` low: ``utx_enb_n``
is 1, ``utx_soc`` 0 and ``utx_data`` 0x00 at once. Neither reset has a minimum low time in
clock cycles: every flop it reaches clears asynchronously, and the internal reset
synchronizers hold their outputs low until their own release (section 6.1), so any pulse
that the cell library's asynchronous clear takes is a complete reset, provided ``clk``
runs: a line reset reaches the ``clk`` side through its synchronizers, in about
``UCS_OPC_SYNC_STAGES + 2`` ``clk`` edges, and the line side's crossing reset stays low over
that time only because it is longer than the ``UCS_OPC_SYNC_STAGES + 1`` line edges of its
own release at the supported clock ratio (section 7.3). A line reset while ``clk`` is
stopped is not supported: the FIFO's read side would leave reset alone. Each reset is
released synchronously to its own clock by the integrator, as for every block.

9.2 ``line_rst_n`` alone: a PHY reset
-------------------------------------

A line reset is the reset of the PHY and of its side of the UTOPIA bus; the ``clk`` domain
keeps running and keeps its configuration and its stored cells.

* **Line.** The pins go idle at once. A cell whose octet 53 had not been on ``utx_data``
  at a line edge with ``line_rst_n`` high is cut; that is the PHY's own reset, in which the
  PHY discards the partial cell. Nothing is sent until the crossing is released.
* **Queue.** The receiver, the acknowledgement, ``FILL``, ``PROM``, ``RD_SLOT``, every
  register and counter are untouched: cells are promised and accepted while there is room,
  as before. The reader and the FIFO's write side run up to ``clk`` edge ``C1 + S``
  (``C1`` the first ``clk`` edge after ``line_rst_n`` falls) and are held in reset from
  ``C1 + S + 1`` until ``xrst_clk_n`` rises (section 6.1); meanwhile no RAM read is issued
  and
  ``FILL`` does not fall.
* **Restart.** The reader starts again from word 0 of slot ``RD_SLOT``, the oldest stored
  cell: it may issue its first read from the second ``clk`` edge after ``xrst_clk_n``
  rises (one edge sets its run flag, so that the reset is never used as logic), and the
  stored cells go out in order with their HEC, each in full from octet 1, at the usual
  latencies (section 5.4) counted from that restart.
* **The cell that is lost.** Let the cell on the line when ``line_rst_n`` falls have octet
  1 at line edge ``s``. If ``line_rst_n`` is low at a line edge at or before ``s + 29``,
  its last RAM word has not been read: the cell is still stored and is sent again, in full,
  after the restart (the PHY never delivered the cut copy). If ``line_rst_n`` is high at
  every line edge up to ``s + 33`` and the cell's octet 53 was not on the bus with
  ``line_rst_n`` high, its slot was freed before the reader stopped (section 5.3: word 12 is
  read at most four ``clk`` edges after ``C1`` of the line edge that loads octet 32): the
  cell is lost. Between the two, either may happen, decided by the ``clk`` edge of its word
  12 read against ``C1 + S``. No other cell is lost: a cell that was not on the line
  has never had its slot freed (the FIFO holds four words, so the reader reaches word 12
  of a cell only after the line has taken at least six of its words). With the line idle
  when ``line_rst_n`` falls, no cell is lost.
* **Counting.** A lost cell is counted in ``ACCEPTED`` and in no other counter. A cell sent
  again is counted once in ``TX_CELLS``, when it is sent in full. ``TX_CELLS`` loses no
  step: the Gray count and its synchronizer are not reset by ``line_rst_n``.

So after any number of line resets, once the queue and the line are idle and every
counter was cleared at the same edge: ``ACCEPTED = TX_CELLS + lost``, with ``lost`` at most
the number of line resets that fell while a cell was on the line. No cell is sent in full
twice, and the cells sent are in the order accepted.

9.3 ``rst_n`` alone: a switch-side reset
----------------------------------------

The ``clk`` domain resets as in section 9.1: the queue is emptied (every stored cell, the
cell in the reader and the words in the FIFO are lost), the registers and counters take
their reset values and ``ack_from_output`` is 0, so no transmitter is promised a slot. The
line side keeps running and never cuts a cell:

* **A cell in progress** (octet 1 already on the bus) is completed: its octets go on with
  ``utx_enb_n`` low and no pause to octet 53, ``utx_soc`` only with octet 1. The octets on
  the bus up to line edge ``R1`` (``R1`` the first line edge after ``rst_n`` falls) are
  the cell's; those from ``R1 + 1`` to octet 53 are 0x00 (in silicon the first 0x00 may be
  at ``R1 + 2``). Such a cell is completed from nothing the ``clk`` domain still holds: the
  remainder of every cell lives in the RAM and the reader until shortly before it is sent,
  and the FIFO holds four words. The PHY therefore receives 53 octets with a correct SOC
  and length whose payload (and, if the reset fell within the first five octets, header or
  HEC) is 0x00 from the reset on. It is never counted in ``TX_CELLS``.
* **No cell in progress:** the line stays idle. A cell whose first word was at the FIFO
  head but had not started is not sent.
* **After the release.** ``TX_CELLS`` and every counter count from their reset value; the
  Gray count of cells sent restarts at 0 at the ``(S + 1)``-th line edge after ``rst_n``
  rises,
  before the crossing is released, so ``TX_CELLS`` counts exactly the cells accepted after
  the release that go out in full. New cells are sent at the usual latencies, counted from
  the release of the crossing (section 6.1); the first one may follow a completed cell back
  to back.

No cell is repeated: the cells that follow are only cells accepted after the release.

9.4 Both resets, and resets in any order
----------------------------------------

With both resets low together everything is cleared as in section 9.1 and the line is idle
at once; they may be released in either order. Resets that overlap in part, or follow one
another, act as the single-domain cases above applied in time order: while ``line_rst_n``
is low the line is idle and the reader is held; while ``rst_n`` is low the queue is empty;
the crossing is released only after both are high (section 6.1), and then on both sides.
The cells that leave afterwards are the cells stored in the queue at that time, in order;
the only partial cells the PHY ever sees are one cut by its own reset and one completed
with 0x00 after a ``clk`` reset.

9.5 Limits
----------

* The line side's crossing reset is asserted asynchronously, because the FIFO's read side
  must be in reset before the write side's reset reaches it through the pointer
  synchronizer. The transmitter's pins and its cell counters are deliberately not on that
  reset (so that a cell in progress is completed). A ``clk`` reset asserted within a flop's
  setup and hold window of the line edge at which a cell would start may therefore leave
  that one start half taken (``utx_soc``, ``utx_enb_n`` and the octet counter resolving
  differently), and a malformed cell can follow. This is a reset-domain crossing that no
  simulation shows; removing it needs a read-side reset asserted synchronously one edge
  ahead of the pointer synchronizer, that is one more synchronizer stage on the FIFO
  pointers, which lengthens every latency of section 5.4.
* A cell in progress at a ``clk`` reset is completed with 0x00 octets rather than with its
  own: sending it in full would need the whole cell on the line side before octet 1, which
  adds the RAM read time of a cell (about 40 ``clk`` edges) to the latency of section 5.4.
  This is a corrupted cell on its connection: after octet 5 its header and HEC are right and
  the far end delivers it with a zeroed payload from the reset on (an AAL5 frame then fails
  its CRC-32; a cell-level user sees the corruption); before octet 5 its HEC is 0x00, wrong
  for all but about one header in 256.
* While the PHY is held in reset the queue keeps accepting cells until it is full, and then
  the level is negative in every frame: every input port controller whose oldest cell is for
  this port retries it, with retry limit 0 without end, and holds the cells behind it until
  the PHY leaves reset.
* A ``clk`` reset empties the queue, and a transmitter that sampled a positive level before
  it counts its cell delivered while this block drops it (the cell arrives in a frame
  without a promise, or was stored and is lost): across the link, an input port controller's
  ``DELIVERED`` can exceed ``ACCEPTED`` by the cells promised or stored at the reset.

10. Errors and misuse
=====================

.. table:: Every error case

   ============================================= ======================================= ==================
   case                                          response                                counted in
   ============================================= ======================================= ==================
   cell with a link CRC mismatch                 discarded; a promise ends               ``CRC_ERRS``,
                                                                                         ``STATUS.CRC_ERR``
   cell cut by the next boundary                 discarded; a promise ends               ``TRUNCATED``,
                                                                                         ``STATUS.TRUNC``
   non-zero byte outside a cell, a second cell   ignored                                 ``STRAY``,
   in a frame                                                                            ``STATUS.STRAY``
   good cell in a frame with a negative level    discarded (its transmitter retries)     ``REFUSED``,
                                                                                         ``STATUS.REFUSED``
   queue full at a take, port enabled            negative level for that frame           ``STATUS.FULL``
   port disabled (``CTRL.EN = 0``, its reset     negative level in every frame: every    ``REFUSED``
   value) while cells are sent to it             cell is refused, and an input port
                                                 controller with retry limit 0 retries
                                                 its cell for ever, holding up the cells
                                                 behind it; enable the port before
                                                 traffic to it starts
   ``CTRL.RX_OFFSET`` 1 or above 56              off frames: nothing received, level 0   ``STATUS.CFG_ERR``
   ``RX_OFFSET`` or ``DEPLOY`` changed while     the frame spanning the change is        --
   enabled                                       mis-framed; its cell may be truncated
                                                 or counted stray
   frame start before the take edge, frame       receiver framing, fabric link           as the receiver
   start held high                               specification, section 7.5              reports
   ``line_rst_n`` alone (PHY reset), at any      line idle at once; queue, registers     ``ACCEPTED``
   time                                          and stored cells kept; the cell on the  only, for a lost
                                                 line is sent again in full or, if its   cell
                                                 slot was already freed, lost (9.2)
   ``rst_n`` alone, at any time                  queue emptied, registers reset; a cell  a completed cell:
                                                 in progress on the line is completed to never
                                                 53 octets with 0x00, nothing else sent
                                                 until new cells arrive (9.3)
   resets overlapping in part, or one after      the cases above in time order (9.4)     as above
   the other
   line clock faster than ``clk / 2``            not supported (7.3)                     --
   unmapped or unaligned address, write to RO    PSLVERR, no effect                      --
   ============================================= ======================================= ==================

11. Units
=========

.. table:: Units

   ================== =========================================================================
   unit               function
   ================== =========================================================================
   ``ucs_lnk_rx``     fabric-link receiver (fabric link specification, section 7)
   ``ucs_opc_ack``    ``ack_next``, ``PROM``, the current frame's promise and cell, accept,
                      refuse and release
   ``ucs_opc_queue``  writer (word assembly, slot), ``FILL``, ``RD_SLOT``, ``HWM``, the RAM
                      port (writes first) and ``ucs_lib_ram_sp``; the reader and word packer
   ``ucs_opc_hec``    HEC of the header word in two registered stages of two CRC steps
   ``ucs_opc_utx``    UTOPIA transmitter on ``line_clk``: FIFO read, octet select, TxClav
                      input flop, Gray count of cells sent
   ``ucs_opc_apb``    APB3 slave, registers, counters, status and ``irq``, the cells-sent
                      synchronizer and its count
   ``ucs_opc``        wiring, the ``ucs_lib_async_fifo`` and the four reset synchronizers of
                      the crossing (section 6.1)
   ================== =========================================================================

Stages hold at most two CRC-8 steps, an 8-bit add and compare, or a 32-bit increment with
saturation; the RAM's read data is registered before any logic.

12. Checks
==========

.. table:: What is checked, and by which make target

   +------------------------------------------------------------+----------------------------------+
   | check                                                      | target                           |
   +============================================================+==================================+
   | Verilator -Wall, slang, Verible format                     | ``make lint``                    |
   +------------------------------------------------------------+----------------------------------+
   | no latch, loop, undriven or multiply driven net            | ``make elab``                    |
   +------------------------------------------------------------+----------------------------------+
   | every UTOPIA cell, register read and ``ack_from_output``   | ``make test`` (the OPC's list,   |
   | equals the reference model; no accepted cell lost other    | written from this document       |
   | than where a reset loses it (sections 9.1 to 9.3); a cell  | alone, independently of the RTL) |
   | accepted in every frame while the queue has room           |                                  |
   +------------------------------------------------------------+----------------------------------+
   | bound checkers: UTOPIA protocol, queue occupancy and       | in every OPC bench, including    |
   | promises, RAM port, FIFO, receiver, APB protocol, the      | runs that reset one domain       |
   | internal resets                                            | alone, except ``opc_nochk``,     |
   |                                                            | which runs three deliberate      |
   |                                                            | test bugs without them so that   |
   |                                                            | the model and the bench's        |
   |                                                            | scoreboards must catch each      |
   +------------------------------------------------------------+----------------------------------+
   | 500 MHz on ``clk`` and 100 MHz on ``line_clk``, ASAP7 slow | ``make synth-opc``               |
   | corner, with the RAM macro                                 |                                  |
   +------------------------------------------------------------+----------------------------------+

``make synth-opc`` (synthesis and floorplan, no wire parasitics, default ``QUEUE_SLOTS``,
one ``fakeram7_256x32`` macro) printed 3,852 cells; worst setup slack on ``clk`` +395.5 ps
(WC) and +688.1 ps (BC), on ``line_clk`` +1,620.0 and +1,831.1 ps (both worst ``line_clk``
paths are the clk side's crossing reset into the line side's asynchronous clears, bounded by
the crossing constraint); worst hold slack on ``clk`` +47.9 ps (WC) and -1.9 ps (BC, into the
macro's write data, before clock tree synthesis and hold repair), on ``line_clk`` +67.2 and
+30.8 ps. The block has not been placed and routed.

.. table:: Bound checkers (``rtl/checkers/opc_checkers.f``)

   ======================== ===================================================================
   checker                  asserts
   ======================== ===================================================================
   ``ucs_opc_ack_chk``      ``FILL + PROM <= QUEUE_SLOTS``; ``ack_next`` implies room and
                            ``CTRL.EN``; ``PROM`` equals the checker's own count of open
                            promises (taken in the last three edges, plus the current frame's
                            until its result); the current frame's promise; a commit only for
                            a good result in a promised frame; one result per promised frame
   ``ucs_opc_queue_chk``    one RAM access per edge, a link write never delayed; writes only in
                            promised frames and into the free slot after the stored ones;
                            ``FILL`` equal to commits minus frees; reads only of stored cells;
                            word index at most 12; ``HWM >= FILL``; the HEC ready when packed;
                            no FIFO write while full; 14 FIFO words per cell with ``SOC`` and
                            ``LAST`` as section 5.3, the first word after ``xrst_clk_n`` a
                            ``SOC`` word; the reader idle and the FIFO not written while
                            ``xrst_clk_n`` is low
   ``ucs_opc_utx_chk``      53 octets with ``utx_enb_n`` low per cell, ``utx_soc`` exactly with
                            octet 1, no pause inside a cell, a start only after TxClav high two
                            edges before ``utx_soc``, idle bus values, the FIFO never empty
                            inside a cell sent from it, no dropped word; after the crossing
                            reset, octets 0x00 to the end of the cell, no FIFO read and no
                            count step for it; one-bit steps of the Gray count
   ``ucs_opc_xrst_chk``     the internal resets of section 6.1: ``xrst_clk_n`` low with
                            ``rst_n`` and from ``C1 + S`` after ``line_rst_n`` falls,
                            ``xrst_line_n`` low with either, ``utx_crst_n`` low with ``rst_n``;
                            the releases no earlier than the table says
   ``ucs_lnk_rx_chk``       the receiver (fabric link specification, section 8)
   library checkers         the FIFO, the synchronizer, the RAM wrapper, the CRC step
   ``ucs_apb_chk``          the APB3 protocol on the top's slave port
   ======================== ===================================================================

13. Assumptions
===============

.. table:: Choices this specification makes

   ==== ============================================================ ===============================================
   id   choice                                                       reason
   ==== ============================================================ ===============================================
   O1   the queue reserves whole 64-byte slots, one per promise      a slot is the unit of the promise; no partial
                                                                     cells in the RAM
   O2   a promised cell found corrupted or truncated is dropped and  the link CRC is the only integrity check; its
        counted, not retried                                         transmitter has already seen a positive level
   O3   ``CTRL.RX_OFFSET = 0`` selects the deployment's default      0 is not a valid offset, and a reset value then
                                                                     works in both deployments with ``DEPLOY`` alone
   O4   ``CTRL.EN`` gates acceptance only; the queue keeps draining  disabling a port must not strand stored cells
   O5   ``FILL`` counts cells until their last RAM read, not their   that is when the slot can be promised again
        last UTOPIA octet
   O6   a counter cleared at an edge keeps the event of that edge    no event is lost between a read and a clear
   O7   ``TX_CELLS`` counts at octet 53 on the line, through a Gray  counts what left the port, not what entered the
        counter                                                      FIFO
   O8   one wait state on every APB transfer                         PRDATA and PSLVERR from flops, as in the other
                                                                     companion blocks
   O9   the header is sent as received; the OPC only adds the HEC    translation is the input port controller's
   O10  a reset of one domain alone is supported at any time: the    a PHY reset must not wipe the configuration
        crossing has its own reset, derived from both (6.1)          or the stored cells, and a switch-side reset
                                                                     must not corrupt the line
   O11  after a line reset the reader restarts from the oldest       the cell on the line was cut by the PHY's
        stored cell; the cell on the line is sent again if its slot  reset, so sending it again repeats nothing;
        was not yet freed, else lost and counted only in             a freed slot may already hold a new cell
        ``ACCEPTED``
   O12  a cell in progress at a ``clk`` reset is completed to 53     a cut cell followed by a later SOC would be
        octets with 0x00 and not counted                             spliced by the PHY; its own octets are gone
                                                                     with the queue (9.5)
   ==== ============================================================ ===============================================
