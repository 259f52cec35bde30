=================================================
ucalegon-switch: input port controller (ucs_ipc)
=================================================

:Scope: ``ucs_ipc``, the input port controller of one switch port: UTOPIA Level 1 receive
        on the line clock, HEC check and correction, connection lookup and header
        translation, two priority queues in one one-port RAM, and the fabric-link
        transmitter with retry, behind an APB3 register file on the switch clock.
:Related: the fabric link specification (ucalegon-switch: fabric cell, link protocol,
          transmitter and receiver), sections "Fabric cell", "Routing byte", "Link timing"
          and "ucs_lnk_tx: fabric-link transmitter"; the library specification
          (ucalegon-switch: library cells of the companion blocks), sections
          "ucs_lib_async_fifo", "Clock-domain crossing" and "ucs_lib_ram_sp"; the element
          specification (ucalegon-switch: switching element and fabric), sections "Frame
          timing", "Routing byte" and "The 16x16 fabric"; ITU-T I.432.1 (HEC), I.361 (header
          layout); ATM Forum UTOPIA Level 1 (af-phy-0017).

.. contents::
   :local:
   :depth: 1

1. Overview
===========

::

   line_clk domain                        |  clk domain
                                          |
   PHY  utp_rx_data, soc  +-----------+   |   +----------+   +-----------+   +-----------+
   ---------------------->| UTOPIA Rx |---+-->| delineate|-->| HEC check |-->| lookup    |
   utp_rx_clav ---------->| enable,   | async |  pack    |   | correct,  |   | table RAM |<--+
   <--------- utp_rx_enb_n| count     | FIFO  | entries  |   | unassigned|   | translate |   |
                          +-----------+ 16x10 +----------+   +-----------+   +-----------+   |
                     ENABLE (sync) <------|                                        |         |
                     overflow toggle ---->|   +--------------------------------+   v         |
                                          |   | judge: fate, counters, I.432   |<--+         |
                                          |   | mode, admission, write words   |             |
                                          |   +--------------------------------+             |
                                          |            | writes (first priority)             |
                                          |            v                                     |
                                          |   +--------------------------------+             |
                                          |   | queue RAM, one port, 32 bit     |            |
                                          |   | high slots | low slots          |<-- APB ---+
                                          |   | pointers, fills, destinations   |   (reads)  |
                                          |   +--------------------------------+             |
                                          |            | reads (second priority)             |
                                          |            v                                     |
   frame_start -------------------------------->+--------------------------+              |
   ack_to_input ------------------------------->| offer select, prefetch,  |--> data_out   |
                                          |     | byte buffer, ucs_lnk_tx  |   (fabric link)|
                                          |     +--------------------------+              |
                                          |   +--------------------------+                 |
   psel .. pwdata ---------------------------->| APB3 registers, counters |-----------------+
   prdata, pready, pslverr, irq <--------------| status, irq              |
                                          |   +--------------------------+

A cell arrives from the PHY over UTOPIA Level 1 (8 bits, cell-level handshake, the IPC on
the ATM-layer side) on ``line_clk``. Each received octet crosses to ``clk`` with its
start-of-cell flag through ``ucs_lib_async_fifo``. On ``clk`` the octets are delineated
into cells by their start flags and packed into 32-bit words; every cell is judged once,
in a fixed order (section 8.1): length, HEC, unassigned or idle, lookup, queue admission.
An admitted cell is written into a 64-byte slot of its priority's queue with its translated
header; ``ucs_lnk_tx`` launches one cell per frame on the fabric link, the head of the high
queue if there is one, else the head of the low queue, and retries it on a negative
acknowledgement.

.. table:: Parameters of ``ucs_ipc``

   ================== ================ ========= ==============================================
   parameter          values           default   meaning
   ================== ================ ========= ==============================================
   ``HDR_FORMAT``     0, 1             0         header format: 0 UNI (GFC, 8-bit VPI), 1 NNI
                                                 (12-bit VPI)
   ``TBL_VPI_BITS``   0 .. 8 (UNI),    2         low VPI bits in the table index
                      0 .. 12 (NNI)
   ``TBL_VCI_BITS``   0 .. 16          6         low VCI bits in the table index
   ``HI_SLOTS``       1 .. 128         8         cell slots of the high-priority queue
   ``LO_SLOTS``       1 .. 128         8         cell slots of the low-priority queue
   ================== ================ ========= ==============================================

Derived: ``TBL_AW = TBL_VPI_BITS + TBL_VCI_BITS`` (1 .. 12), the table has ``2^TBL_AW``
entries of 62 bits (default 256); the queue RAM has ``16 * (HI_SLOTS + LO_SLOTS)`` words
of 32 bits rounded up to a power of two, ``2^QRAM_AW`` with ``QRAM_AW = 4 + log2(HI_SLOTS +
LO_SLOTS)`` rounded up (default 256 words, one ``fakeram7_256x32`` macro in the layout; the
words beyond the slots are never used, so that every address a flop can hold, also before
reset, is a word of the RAM). A parameter outside its range stops elaboration.
The crossing FIFO has 16 words of 10 bits (section 4).

2. Pins
=======

Every output comes straight from a flop (``data_out`` from the transmitter's). The UTOPIA
inputs enter flops of ``line_clk`` through at most a few gate levels (the enable decision
and the start-flag qualifier); the link and APB inputs enter flops of ``clk``, except
``frame_start``, which also enters the transmitter's
next-value logic (fabric link specification, section "Pins" of ``ucs_lnk_tx``): the
integrator drives it from a flop.

.. table:: ``ucs_ipc`` pins

   ================= ===== ======= ======= ======================================================
   pin               dir   width   reset   meaning
   ================= ===== ======= ======= ======================================================
   ``clk``           in    1       --      switch clock, rising edge
   ``rst_n``         in    1       --      ``clk`` domain reset, asynchronous assert, active low,
                                           released synchronously to ``clk``; also resets the
                                           crossing (section 14)
   ``line_clk``      in    1       --      UTOPIA receive clock (RxClk); the ATM layer supplies
                                           it, the integrator routes the same clock to the PHY
   ``line_rst_n``    in    1       --      ``line_clk`` domain reset, as ``rst_n``; resets the
                                           line side and the crossing, nothing else of ``clk``
                                           (section 14)
   ``utp_rx_data``   in    8       --      RxData, octet from the PHY
   ``utp_rx_soc``    in    1       --      RxSOC, high with the first octet of a cell
   ``utp_rx_clav``   in    1       --      RxClav, the PHY has a complete cell to transfer
   ``utp_rx_enb_n``  out   1       1       RxEnb*, active low: the PHY drives an octet in the
                                           next cycle
   ``frame_start``   in    1       --      external frame start ``t0`` of the fabric
   ``data_out``      out   8       0x00    fabric input link
   ``ack_to_input``  in    1       --      acknowledgement from the element for this link
   ``psel``          in    1       --      APB3 select
   ``penable``       in    1       --      APB3 enable
   ``pwrite``        in    1       --      APB3 write
   ``paddr``         in    12      --      APB3 byte address
   ``pwdata``        in    32      --      APB3 write data
   ``prdata``        out   32      0       APB3 read data, valid with ``pready``
   ``pready``        out   1       0       APB3 ready; 0 outside the completing edge
   ``pslverr``       out   1       0       APB3 error, valid with ``pready``
   ``irq``           out   1       0       ``|(STATUS & IRQ_EN)``, registered, level
   ================= ===== ======= ======= ======================================================

Conventions, as in the fabric link specification: every pin is sampled at rising edges of
its clock; ``x(t)`` is the value of pin ``x`` at edge ``t``; a flop that loads at edge ``t``
shows its new value at edge ``t + 1``; intervals are half open. ``u`` names edges of
``line_clk``, ``t`` edges of ``clk``.

3. UTOPIA receive
=================

3.1 Protocol as implemented
---------------------------

The IPC is the ATM-layer side of a UTOPIA Level 1 receive interface with the cell-level
handshake: it drives ``utp_rx_enb_n`` and ``line_clk``, the PHY drives ``utp_rx_data``,
``utp_rx_soc`` and ``utp_rx_clav``. The points the standard leaves open are fixed by the
assumptions U1 to U7 (section 20).

* **Octet timing (U1).** The PHY samples ``utp_rx_enb_n`` at each edge; when it is low at
  edge ``u``, the PHY drives one valid octet for edge ``u + 1``. The IPC takes the octet at
  ``u + 1`` exactly when its own ``utp_rx_enb_n(u) = 0``; at every other edge the bus is
  ignored, whatever ``utp_rx_soc`` shows.
* **Start of a transfer (U2).** With no transfer in progress the IPC samples
  ``utp_rx_clav`` at every edge; ``utp_rx_clav(u) = 1`` (and ``CTRL.ENABLE`` set in the line
  domain) drives ``utp_rx_enb_n`` low from ``u + 1``, so the first octet is on the bus at
  ``u + 2``.
* **A cell is 53 enables (U3).** Once started, the IPC enables exactly 53 octets of a cell
  on consecutive edges and the PHY delivers an octet after each enable; the IPC never
  pauses inside a cell.
* **Back to back (U4).** At the edge at which the IPC enables a cell's 53rd octet it has
  the 52nd octet on the bus; ``utp_rx_clav`` sampled at that edge decides: 1 keeps
  ``utp_rx_enb_n`` low, and the next cell's first octet follows the 53rd with no gap; 0 (or
  ``ENABLE`` cleared) raises ``utp_rx_enb_n`` after the 53rd enable.
* **Realignment (U5).** An octet with ``utp_rx_soc`` high starts a cell wherever it comes:
  the IPC restarts its count of the cell's enables at it (so a transfer always ends 53
  octets after the last start flag it saw, if the PHY keeps ``utp_rx_clav`` low).
* **No parity (U6).** RxPrty is not used.

Clearing ``CTRL.ENABLE`` (seen in the line domain through a synchronizer) lets the cell in
progress complete its 53 enables and starts no new transfer. The only pause inside a cell
is a reset (section 14): the enable rises at once and the PHY keeps the rest of the cell
(U7).

3.2 Cycle model
---------------

At each edge ``u`` of ``line_clk`` at which the line side's crossing reset is released
(section 14). State: ``enb_n`` (the pin), ``exp`` (an octet is due at this edge), ``cnt``
(octets of the current cell enabled so far, 0 .. 53), ``en`` (``CTRL.ENABLE`` through a
two-flop synchronizer that the same crossing reset clears)::

   valid    = exp
   soc      = valid and utp_rx_soc(u)
   inflight = not enb_n                      # an octet enabled at u arrives at u + 1
   base     = 1 + inflight if soc else cnt
   if base == 0 or base == 53:               # cell boundary
       go = en and utp_rx_clav(u);  cnt' = 1 if go else 0
   else:
       go = 1;                      cnt' = base + 1
   enb_n' = not go
   exp'   = inflight
   if valid:  push {soc, last = enb_n, octet = utp_rx_data(u)} into the crossing FIFO
              (the write is registered: it enters the FIFO at edge u + 1)

``last`` is 1 when no octet follows at the next edge (the IPC's enable was high at ``u``),
the end of a transfer. A push that finds the FIFO full loses the octet and toggles the
overflow flag (section 4). The line side's crossing reset clears ``enb_n`` to 1, ``exp``,
``cnt`` and ``en`` to 0, and the overflow flag, asynchronously: a transfer in progress stops
at once (section 14).

3.3 Timing
----------

A transfer from idle and two cells back to back; ``Hn`` header octets, ``E`` the HEC,
``Pn`` payload, ``'`` the second cell::

   edge          u0   u1   u2   u3   u4   ...  u53  u54  u55  u56  ...  u106 u107 u108
   utp_rx_clav   1    x    x    x    x         1    x    x    x         0    x    x
   utp_rx_enb_n  1    0    0    0    0    ...  0    0    0    0    ...  0    1    1
   utp_rx_soc    x    x    1    0    0    ...  0    0    1    0    ...  0    0    x
   utp_rx_data   x    x    H1   H2   H3   ...  P47  P48  H1'  H2'  ...  P47' P48' x
   octet taken             1    2    3    ...  52   53   1'   2'   ...  52'  53'
                                 clav at u53 (octet 52 on the bus) ^: the next cell follows

At ``u106`` (octet 52' on the bus) ``utp_rx_clav`` is 0: ``utp_rx_enb_n`` rises at
``u107``; the 53rd octet, at ``u107``, is pushed with ``last = 1``.

4. Clock crossing and clock ratio
=================================

Each taken octet crosses as one 10-bit word ``{soc, last, octet}`` through
``ucs_lib_async_fifo`` (``WIDTH = 10``, ``DEPTH = 16``, ``SYNC_STAGES = 2``). ``CTRL.ENABLE``
crosses to ``line_clk`` through ``ucs_lib_sync``; the line side's overflow flag crosses to
``clk`` as a toggle through ``ucs_lib_sync`` and sets ``STATUS.LINE_OVF`` on each change.
Each domain has a *crossing reset*: a ``ucs_lib_sync`` of ``IPC_SYNC_STAGES = 2`` stages used
as a reset synchronizer (``WIDTH = 1``, ``sync_in`` tied high, asynchronous clear
``rst_n & line_rst_n``) and one flop behind it, gated with the pins, so that it falls with
either pin, asynchronously, and rises synchronously to its own clock (section 14). It clears both sides of the FIFO, the two
synchronizers above and everything that holds the state of a cell crossing, in both domains,
and nothing else. Nothing else crosses, apart from the asynchronous assertion of the
crossing resets, which clear flops of the other domain without a synchronizer (section 14).

The ``clk`` side reads the FIFO at every edge at which it is not empty; nothing on the
``clk`` side ever stalls the read (section 10). So the FIFO never fills while
``f(line_clk) <= f(clk)``: the library specification ("Throughput and minimum depth") gives
9 words for equal frequencies in silicon and 5 at 100 MHz against 500 MHz.

.. table:: Clock ratio

   ============================================ ==================================================
   ratio                                        behaviour
   ============================================ ==================================================
   ``f(line_clk) <= f(clk)``, any phase         supported: every taken octet reaches ``clk``
                                                (target: ``line_clk`` 100 MHz, ``clk`` 500 MHz)
   ``f(line_clk) > f(clk)``                     not supported: octets are lost at the full FIFO,
                                                ``STATUS.LINE_OVF`` is set, and the cells they
                                                belonged to are counted short, long or orphan
   ============================================ ==================================================

A word pushed at line edge ``u + 1`` can be read from clk edge ``R1 + 3`` (``R1`` the first
clk edge after ``u + 1``), one edge later in silicon (library specification, "Latencies").

5. Cell delineation
===================

On ``clk`` the words are read in order, one per edge at most; ``R`` names the edge at which
a word is read. Delineation uses only the start flags, the count of octets and ``last``.
The state is ``n``, the octets of the open cell (0: none open), and ``skip``, set while
octets without a start flag are discarded uncounted: those of a long cell after its 54th,
and those that come after a crossing reset before the first start flag. The clk side's
crossing reset clears ``n`` to 0 and sets ``skip`` to 1 (section 14).

.. table:: Judging each word ``{soc, last, octet}``

   ============================ ================================================================
   word                         effect
   ============================ ================================================================
   ``soc = 1``                  if ``n = 53``: the open cell is complete (END); if ``1 <= n <=
                                52``: the open cell is *short* (ABORT short). Then a new cell
                                opens with this octet as octet 1: ``n = 1``, ``skip = 0``
   ``soc = 0``, ``n = 0``       not part of a cell: if ``skip`` it is discarded uncounted (it
                                belongs to the long cell already counted, or to a cell that a
                                reset cut); otherwise an *orphan* octet, counted
                                (``RX_ORPHAN``)
   ``soc = 0``,                 octet ``n + 1`` of the open cell; at ``n + 1 = 53``: the cell is
   ``1 <= n <= 52``             complete at once (END) if ``last = 1``, otherwise it stays open
                                with ``n = 53`` until the next word decides
   ``soc = 0``, ``n = 53``      a 54th octet: the cell is *long* (ABORT long); ``n = 0``,
                                ``skip = 1``
   ============================ ================================================================

So a cell is the octets from one start flag to the next. A cell of 53 octets is complete
when the next word has ``soc = 1`` or when its 53rd octet carries ``last = 1``; with the
handshake of section 3 the 53rd octet of a cell that is not followed at once carries
``last``, so no complete cell waits for a later cell. A 54th octet that follows without a
start flag at the next edge makes the cell long; octets without a start flag after a pause
(a new transfer that does not begin with ``soc``) are orphans, except before the first start
flag after a crossing reset (``skip``). Octets 1 to 4 form the header
word (octet 1 in bits 31:24), octet 5 is the HEC, octets 6 .. 53 the 12 payload words
(octets ``6 + 4(j-1) .. 9 + 4(j-1)`` in word ``j``, first octet in bits 31:24).

Delineation emits at most one *entry* per word into a fixed pipeline: HDR (the header word
and the HEC, at octet 5), DATA ``j`` (at octets 9, 13, .., 53), END, ABORT short, ABORT
long, ORPHAN (an orphan octet), or DATA 12 with END when the 53rd octet carries ``last``. A
cell shorter than 5 octets has no HDR; its ABORT alone counts it.

6. Header error control
=======================

6.1 Check and correction
------------------------

The HEC is the CRC-8 of the four header octets (generator ``x^8 + x^2 + x + 1``, MSB first,
initial value 0, ``ucs_lib_crc8`` steps), XORed with the coset 0x55 (I.432.1). The
*syndrome* of a received header ``h`` (32 bits) with HEC ``e`` is::

   s = crc8(h) ^ 0x55 ^ e

``s = 0``: no error. ``s`` equal to the syndrome of one of the 40 single-bit errors of the
40-bit code word: a *single-bit* error at that position; for header bit ``i`` (bit 31 =
octet 1 MSB) it is ``crc8`` of the word with only bit ``i`` set, for HEC bit ``j`` it is
``1 << j``. These 40 values are distinct and non-zero. Any other ``s``: a *multi-bit* error.
Correction of a single-bit error in the header flips that bit; an error in the HEC bit
itself leaves the header as it is.

6.2 Correction and detection modes
----------------------------------

The I.432.1 receiver state machine, one bit of state, reset to CORRECTION, updated by every
cell of 53 octets (never by a short or long cell), at the cell's END (section 8.1):

::

                       s = 0                          s != 0 (discard)
                    +-------+                        +-------+
                    |       v                        |       v
                 +------------+   s != 0          +-----------+
   reset ------->| CORRECTION |------------------>| DETECTION |
                 +------------+  single: correct  +-----------+
                        ^        multi: discard          |
                        |                                |
                        +--------------------------------+
                                  s = 0

.. table:: HEC verdict of a cell of 53 octets

   ================ ======================== ===================== ==================== ===========
   syndrome         mode CORRECTION and      otherwise (DETECTION, verdict              next mode
                    ``CTRL.HEC_CORRECT = 1`` or correction off)
   ================ ======================== ===================== ==================== ===========
   0                pass                     pass                  pass                 CORRECTION
   single-bit       pass, corrected          discard               ``HEC_CORR`` or      DETECTION
                    (``HEC_CORR``)           (``HEC_ERR``)         ``HEC_ERR``
   multi-bit        discard (``HEC_ERR``)    discard (``HEC_ERR``) ``HEC_ERR``          DETECTION
   ================ ======================== ===================== ==================== ===========

With ``CTRL.HEC_CORRECT = 0`` no header is corrected and every non-zero syndrome discards,
but the mode still follows the diagram, so that setting the bit later starts from a defined
mode. ``STATE.HEC_DETECT`` shows the mode. The verdict of a cell is taken with the mode left
by the previous cell of 53 octets. (The I.432.1 delineation states HUNT, PRESYNC and SYNC
are not needed: UTOPIA's start flag delineates.)

6.3 Unassigned and idle cells
-----------------------------

A passing cell whose header, after correction, is an unassigned or an idle cell's is
dropped and counted (``UNASSIGNED``), with no ``STATUS`` bit; it is not looked up:

* *unassigned* (ITU-T I.361, pre-assigned header values): VPI 0, VCI 0 and CLP 0, whatever
  the GFC bits (UNI) and the PT bits, that is ``h & 0x0FFF_FFF1 = 0`` in the UNI format and
  ``h & 0xFFFF_FFF1 = 0`` in the NNI format;
* *idle* (ITU-T I.432): the header ``0x0000_0001``, in both formats.

Any other header with VPI 0 and VCI 0 (CLP 1 with a non-zero GFC or PT, say) is looked up
like any other.

7. Connection lookup and header translation
===========================================

7.1 Index
---------

From the header after correction: UNI ``VPI = h[27:20]`` (8 bits), ``GFC = h[31:28]``; NNI
``VPI = h[31:20]`` (12 bits); both ``VCI = h[19:4]``, ``PT = h[3:1]``, ``CLP = h[0]``. The
table index is the concatenation of low bits::

   index = { VPI[TBL_VPI_BITS-1:0], VCI[TBL_VCI_BITS-1:0] }     (VPI bits high)

Default: ``index = {VPI[1:0], VCI[5:0]}``. With ``TBL_VPI_BITS = 0`` the index is VCI bits
only. The table is direct mapped: software places each connection at its index; two
connections with the same index cannot both be set up.

7.2 Table entry
---------------

62 bits, reached over APB as two words (section 11):

.. table:: Table entry

   ========== ============ ========= ========================================================
   word       bits         name      meaning
   ========== ============ ========= ========================================================
   DATA0      15:0         ``MVCI``  VCI to match
   DATA0      27:16        ``MVPI``  VPI to match (12 bits; in UNI a value above 255 never
                                     matches)
   DATA0      31:28        ``DEST``  destination port 0 .. 15 (the 4x4 element uses bits 1:0)
   DATA1      15:0         ``OVCI``  outgoing VCI
   DATA1      27:16        ``OVPI``  outgoing VPI (UNI uses bits 7:0; bits 11:8 are stored
                                     and read back)
   DATA1      28           ``PRIO``  1 high-priority queue, 0 low
   DATA1      30:29        --        not stored, read 0
   DATA1      31           ``VALID`` entry in use
   ========== ============ ========= ========================================================

*Hit*: ``VALID = 1`` and ``MVPI`` equals the cell's VPI (zero-extended to 12 bits in UNI) and
``MVCI`` equals its VCI. Otherwise a *miss*: the cell is dropped, counted (``MISS``), and
its header after correction is kept in ``MISS_HDR`` (the last miss wins). The table RAM is
not reset: software writes every entry it relies on (an entry whose ``VALID`` is unknown
after power-up may hit).

7.3 Translation
---------------

The outgoing header, carried as bytes 4 .. 7 of the fabric cell (HEC removed)::

   UNI:  { GFC, OVPI[7:0], OVCI, PT, CLP }
   NNI:  { OVPI[11:0],     OVCI, PT, CLP }

GFC, PT and CLP are those of the received header after correction.

8. Judgement, queues and admission
==================================

8.1 Order of judgement
----------------------

Each cell ends in exactly one outcome, judged in this order; a cell that fails a step is
not judged by later steps and counts only the counter of that step:

.. table:: Outcomes

   ===== =============================================== ========================================
   step  condition                                       outcome, counter
   ===== =============================================== ========================================
   1     fewer than 53 octets                            dropped, ``RX_SHORT``
   1     more than 53 octets (section 5)                 dropped, ``RX_LONG``
   2     53 octets: every one of the following counts    ``RX_CELLS``
         ``RX_CELLS`` first
   2     HEC discard (section 6.2)                       dropped, ``HEC_ERR``
   3     unassigned or idle                              dropped, ``UNASSIGNED``
   4     table miss                                      dropped, ``MISS``, ``MISS_HDR``
   5     ``CLP = 1`` and ``fill(q) >= CLP_TH(q)``        dropped, ``CLP_DROP``
   6     ``fill(q) = SLOTS(q)``                          dropped, ``QDROP_HI`` or ``QDROP_LO``
   7     otherwise                                       queued, ``QUEUED``
   ===== =============================================== ========================================

A corrected header also counts ``HEC_CORR``, whatever its outcome after step 2. ``q`` is the
queue of the entry's ``PRIO``; ``SLOTS`` is ``HI_SLOTS`` or ``LO_SLOTS``; ``CLP_TH`` is the
field of the ``CLP_TH`` register for that queue. Selective discard is judged before the
full queue: a ``CLP = 1`` cell that meets its threshold counts ``CLP_DROP`` even if the
queue is also full; with a threshold above ``SLOTS`` no cell is dropped for CLP.

*Fill.* ``fill(q)`` is the number of cells held by queue ``q`` (queued, not yet delivered or
dropped by the transmitter, the head in flight included) at the *admission edge* of the
cell, the judge edge of its HDR entry (section 15), as it is held at that edge: a cell that
the transmitter delivers or drops at the same edge still counts, so a cell judged at the edge
at which a full queue's head leaves is dropped (unlike the offer selection of section 9.2,
which sees the fill after the edge's pop). A cell is admitted or dropped at that edge; the counters of every step are applied at the judge edge of its END or ABORT entry,
with the admission result kept from its HDR. So the fill that admitted a cell may have
fallen by its END, never risen: between a cell's HDR and END no other cell is queued.

8.2 Queues and slots
--------------------

The queue RAM holds ``HI_SLOTS + LO_SLOTS`` slots of 16 words (64 bytes): slots ``0 ..
HI_SLOTS - 1`` form the high queue, the next ``LO_SLOTS`` the low queue; slot ``k`` is words
``16k .. 16k + 15``. Each queue is a circular buffer of its slots with a head, a tail and a
fill; the destination port of each slot is kept beside the pointers.

.. table:: Slot layout

   ========= =========================================================================
   word      content
   ========= =========================================================================
   0         translated header, octet 1 in bits 31:24 (fabric cell bytes 4 .. 7)
   1 .. 12   payload, word ``j`` = payload octets ``4j - 3 .. 4j``, first in bits 31:24
   13 .. 15  not written
   ========= =========================================================================

An admitted cell writes word 0 at its HDR entry and word ``j`` at DATA ``j``, into the tail
slot of its queue. At END the cell is *committed*: the tail advances, the fill rises by one
and the cell can be offered. A short or long cell that was admitted is not committed; its
slot is written again by the next admitted cell. A dropped cell writes nothing.

When a cell's result is delivered or dropped at the retry limit (section 9), it leaves its
queue: the head advances and the fill falls by one at the result's edge.

9. Transmission
===============

9.1 Transmitter settings
------------------------

``ucs_lnk_tx`` (fabric link specification, section "ucs_lnk_tx") takes ``cfg_deploy`` from
``CTRL.DEPLOY``, ``cfg_launch``, ``cfg_ack``, ``cfg_frame_len`` and ``cfg_retry_limit`` from
the registers ``LAUNCH``, ``ACK``, ``FRAME_LEN`` and ``RETRY_LIMIT``, unregistered; its
``frame_start``, ``ack_to_input`` and ``data_out`` are the block's pins, and its cell source
is the offer register (section 9.2). Its ``lnk_tx_cfg_err`` sets ``STATUS.CFG_ERR``. The
routing byte, tag, pads, CRC, cut and result rules are the transmitter's. The settings are
checked as they are at each edge: from the reset settings (16x16 fabric) to the 4x4
element's, write ``CTRL.DEPLOY = 0`` first (``LAUNCH`` 6, ``ACK`` 37 and ``FRAME_LEN`` 64 are
valid for both deployments), then ``LAUNCH`` and ``ACK``; writing ``LAUNCH = 1`` while
``DEPLOY`` is still 1 is an invalid setting for a few edges and leaves ``STATUS.CFG_ERR`` set
until software clears it.

*Source port.* A cell takes ``CTRL.PORT``, as it stands at that edge, as its source port at
the first selection edge that offers it (section 9.2), and every later offer of the same cell
carries that port: the resend of a retry, the resend at a ``LAUNCH = 1`` cut, an offer again
after a high cell replaced it (section 9.3) or after ``CTRL.ENABLE`` was cleared and set. A
``PORT`` write completing at ``w`` (section 11.1) therefore applies to the cells first offered
at a selection edge from ``w + 1`` on; the offer holds while the transmitter holds its cell,
and no cell goes out under two source ports. Only a queue head is offered, and a head leaves
its queue only at a pop, so the IPC keeps per queue the head's port and whether the head has
been offered, cleared when that queue pops; a selection at the edge of a pop offers the new
head, which has not been offered.

9.2 Offer and strict priority
-----------------------------

The IPC offers one cell: ``cell_valid``, ``cell_dest`` (the slot's ``DEST``), ``cell_prio``
(1 for the high queue), ``cell_src`` (its source port, section 9.1) and ``cell_new``, from an
offer register. The transmitter samples the offer at an offer edge it does not announce, and
the offer must hold from that edge to the launch's result; so the IPC changes a valid offer
only at edges at which no launch can be pending. At a *selection edge* the offer register loads::

   if not CTRL.ENABLE:        no offer
   elif fill(high) > 0:       head of the high queue
   elif fill(low)  > 0:       head of the low queue
   else:                      no offer
   cell_src = (the choice has been offered) ? its port : CTRL.PORT
   cell_new = (the transmitter holds a retried cell) and (the choice is not that cell)

with the fills as they stand after the edge's pop but before a commit at the same edge.
The selection edges are:

1. an edge at which the IPC sees ``lnk_tx_delivered``, ``lnk_tx_dropped``, or
   ``lnk_tx_retry`` without ``lnk_tx_launch`` (the transmitter ignores offers before the
   next edge, fabric link specification section "Cell source and byte schedule");
2. every edge at which the offer register holds no offer and no cell is in flight;
3. edge ``t0 + 1`` after a frame start at ``t0``, when no cell is in flight and ``LAUNCH``
   is 4 or more in each of ``settings(t0 - 3)``, ``settings(t0 - 2)`` and
   ``settings(t0 - 1)`` (fabric link specification, section "Settings"; absent settings
   count as less than 4).

A cell is *in flight* from the edge of its ``lnk_tx_launch`` to the edge of its result.

*No launch is pending at a selection edge.* A launch at a load edge ``l`` takes the offer
of its offer edge ``o = l - 1`` and shows ``lnk_tx_launch`` at ``ta = l + 1``; an offer loaded
at edge ``e`` is seen from ``e + 1``. A change at ``e`` therefore harms only a launch at
``l = e`` or ``l = e + 1``, which takes the old offer while the IPC records the new one as in
flight at ``ta``; a launch at ``l <= e - 1`` has its cell in flight at ``e``, which edges 2
and 3 exclude and edge 1 is the result of. At edge 1 the earliest launch is at ``e + 2``
(its offer edge comes after the result pulse, fabric link specification, section "Cell
source and byte schedule"). At edge 2 the offer at ``e`` is none, so nothing launches at
``e + 1``, nor at ``e``: the offer at ``e - 1`` was none too, or was withdrawn at a selection
edge ``e - 1``, at which no launch at ``e`` was pending. At edge 3, ``e = t0 + 1``, a frame
start at ``t`` has its load edge at ``t + max(LAUNCH, 1) - 1``, with ``LAUNCH`` from
``settings(t - 3)``, and a later frame start takes it away (fabric link specification,
section "Frames and the launch point"), so no load edge comes at ``t0 + 1`` or ``t0 + 2``
when every row holds:

.. table:: Load edges near a selection edge ``t0 + 1`` (``L = max(LAUNCH, 1)``)

   ===================== ===================== ===================== ====================
   frame start           its ``LAUNCH`` from   its load edge         after ``t0 + 2`` if
   ===================== ===================== ===================== ====================
   before ``t0``         \-                    none from ``t0`` on   always (taken away)
   ``t0``                ``settings(t0 - 3)``  ``t0 + L - 1``        ``L >= 4``
   ``t0 + 1``            ``settings(t0 - 2)``  ``t0 + L``            ``L >= 3``
   ``t0 + 2``            ``settings(t0 - 1)``  ``t0 + L + 1``        ``L >= 2``
   ``t0 + 3`` or later   \-                    ``t0 + 3`` or later   always
   ===================== ===================== ===================== ====================

A frame start at ``t0 + 2`` is not known at ``t0 + 1``, so edge 3 needs every row to hold;
one threshold of 4 for all three settings covers them.

The offer therefore changes only from no offer to an offer (2), after a result (1), and at
``t0 + 1`` of a frame whose launch point is late enough (3). *Strict priority*: a launched
low cell was chosen at a selection edge at which the high queue was empty. A high cell
committed after that edge, while the low cell is offered, waits for the next selection
edge: with ``LAUNCH >= 4`` (the fabric default is 6) that is the next frame's ``t0 + 1``, so
it goes first in the next frame at the latest; with ``LAUNCH`` 1 to 3 (the 4x4 element
default is 1) the low cell is launched first and the high cell follows in the frame after
its result. A frame that starts two or three edges after a ``LAUNCH`` write (completing at
``w``, section 11.1, so ``t0 = w + 2`` or ``w + 3``) that lowers ``LAUNCH`` from 4 or more to
3 or less has no edge 3 either: there too the offered low cell keeps its offer and goes
first (launched with ``LAUNCH`` from ``settings(t0 - 3)`` unless a later frame start takes
its load edge), and the high cell follows in the frame after its result.

9.3 Retry, replacement and the retry count
------------------------------------------

A cell whose result is ``lnk_tx_retry`` stays at its queue head and is held by the
transmitter. At that selection edge the IPC offers the head of the high queue if there is
one, else the head of the low queue (section 9.2): the retried cell itself when it is high,
or when it is low and the high queue is empty, and otherwise a high cell:

* the same cell: ``cell_new = 0``, resent unchanged, its retries count on towards
  ``RETRY_LIMIT``;
* another cell (a high head ahead of a retried low cell): ``cell_new = 1``, a replacement.
  The transmitter forgets the retried cell. It stays at the head of the low queue and is
  offered again when the high queue is empty, as a new cell with the source port of its
  first offer: its retry count starts again from zero at that launch. ``RETRY_LIMIT``
  therefore bounds the retries between two replacements, not the cell's lifetime;
  ``RETRIES`` counts every retry result.

A cut of a ``LAUNCH = 1`` load edge (``lnk_tx_retry`` with ``lnk_tx_launch``) resends at once;
it is not a selection edge and the offer holds. ``lnk_tx_dropped`` removes the cell from its
queue (``RETRY_DROPS``); ``lnk_tx_delivered`` removes it (``DELIVERED``).

9.4 Prefetch and byte schedule
------------------------------

The transmitter requests byte ``k`` (cell byte ``4 + k``) at ``ta + k`` and takes it from
``cell_data`` at ``ta + k + 2``. Byte ``k`` is bits ``31 - 8(k mod 4) .. 24 - 8(k mod 4)``
of slot word ``k / 4``. The IPC keeps a *head word* register (word 0 of the offered cell)
and a two-word ring for words 1 .. 12 (word ``j`` in entry ``j mod 2``):

* **Head word.** Read at every selection edge ``e`` that changes the offered cell: the read
  request loads at ``e``, the RAM reads at ``e + 1`` and the head word is in place at
  ``e + 2``. The earliest launch after ``e`` has ``o = e + 1``, ``ta = e + 3`` and takes byte
  0 at ``ta + 2 = e + 5``. A resend of the same cell uses the head word it has.
* **Ring.** At the edge ``ta`` of ``lnk_tx_launch`` the ring restarts: word 1 is requested
  at ``ta``, word 2 at the edge at which word 1 is read, word ``j >= 3`` once word ``j - 2``
  has been served (its last byte taken into the output register at ``ta + 4(j-2) + 4``).
* **Port.** A request is read at the first edge after it loads at which the writer does not
  write (section 10) and the reader did not read at the edge before: the reader's reads are
  at least two edges apart.
* **Cut.** A launch cut at edge ``t'`` (``lnk_tx_cut`` at ``t' + 1``) makes the reads that
  come at edges up to ``t'`` and none after: at ``t' + 1`` its pending request is withdrawn
  before the port serves it and the ring stops, so ``t' + 1`` is left to the writer or APB.
  A word read up to ``t'`` may hold bytes that were due after ``t'``; those bytes are never
  requested (the transmitter requests none after its cut edge, fabric link specification,
  section "Cell source and byte schedule"). The reads that the cut starts are requested at
  ``t' + 1`` and read from ``t' + 2`` on: word 1 of the resend at a ``LAUNCH = 1`` cut (the
  ring restarts, the head word stays), or the head word of a new selection (a replacement,
  or the next cell after a drop).
* **Output.** The request (``lnk_tx_rd_idx``) is registered at ``ta + k``; at ``ta + k + 1``
  the byte is selected from the head word (``k < 4``) or the ring and registered into
  ``cell_data``, which the transmitter samples at ``ta + k + 2``.

.. table:: Read deadlines (a read requested at ``r`` is in its register at ``r + 2`` when
           the port is free at ``r + 1``; a register is used at the edge after it loads;
           slack: the edges a read may wait after its earliest read, ``r + 1``, or
           ``r1 + 2`` for word 2)

   ============== ======================= ======================= ==============
   word           requested at            in its register by      slack (edges)
   ============== ======================= ======================= ==============
   0 (head)       ``e``                   ``ta >= e + 3``         1
   1              ``ta``                  ``ta + 4``              2
   2              word 1's read ``r1``    ``ta + 8``              4
   ``j >= 3``     ``ta + 4j - 4``         ``ta + 4j``             2
   ============== ======================= ======================= ==============

Word 2's earliest read is ``r1 + 2``, as the reader never reads at two edges in a row; its
slack of 4 holds for ``r1 = ta + 1`` (latest read ``ta + 7``). A read waits for the writer,
which writes at most once in any 4 edges (section 10), and, when its request loads at the
edge of another read, for the edge after that read. That happens only to:

* word 2, loaded at word 1's read: a write delays word 1 (``r1 = ta + 2``) or word 2, not
  both, so word 2 is read by ``ta + 4``, three edges before its deadline;
* a head word loaded at a selection edge ``e`` at which an earlier selection's head word is
  read (no ring read comes at a selection edge: an uncut launch's last one is long before
  its result, a cut launch's pending one is withdrawn at its result edge). If that read was
  requested at ``e - 2``, it waited for a write at ``e - 1``, and the next write comes at
  ``e + 3`` or later. If it was requested at ``e - 1``, the offer changed between two
  selection edges in a row without a result, which only a high cell committed at ``e - 1``
  by an END entry does (after DATA 12 with END the write at ``e`` delays that read and the
  new request replaces it); that cell's last word was written by ``e - 1``, and the next
  cell's header word, judged four words after the END, is written at ``e + 4`` or later. The
  head word waits one edge.

Every other read waits for the writer alone, at most one edge, within its slack: every read
meets its deadline, and the link carries a byte at every edge from the routing byte to the
CRC.

9.5 Throughput
--------------

* A cell committed while no cell is offered or in flight is offered at the edge after the
  commit (selection edge 2), so it can be launched with its offer edge two edges after the
  commit.
* After a result at edge ``d + 1`` the next cell (or the resend) is offered at ``d + 1`` and
  seen at ``d + 2``, the earliest offer edge the transmitter accepts: a cell is launched in
  every frame while one is queued, and a retry goes out in the very next frame, for every
  frame length for which the transmitter does so (fabric link specification, section
  "Throughput": ``L >= 59`` in the 4x4 element deployment, every valid ``L`` in the fabric;
  at ``L`` = 57 and 58 in the 4x4 element every result leaves one frame empty, a limit of
  that specification).

10. RAM ports and bandwidth
===========================

.. table:: Users of the queue RAM port (one access per edge)

   ======== ========== ========================================================================
   priority user       worst-case demand
   ======== ========== ========================================================================
   1        writer     one write per entry with a RAM word; entries of one cell are at least
                       4 octets apart and octets reach the judge at most one per clk edge, so
                       at most one write in any 4 consecutive edges (13 per 53 octets)
   2        link       one head-word read per selection that changes the cell (no cell in
            reader     flight), up to 12 ring reads per launch (a cut launch reads nothing
                       after its cut edge), never at two consecutive edges (section 9.4)
   3        APB        one read per ``QRAM_DATA`` access
   ======== ========== ========================================================================

The writer never waits, and the link reader's reads meet every deadline of section 9.4. The
worst case for APB counts every read the port serves: every head word (also one whose offer
the next selection edge replaces), every ring read, the reads a cut launch still makes up to
its cut edge ``t'``, and the reads that a cut starts at ``t' + 2`` (the resend's ring restart
at ``LAUNCH = 1``, a new selection's head word). The reader never reads at two consecutive
edges, so it uses at most 2 of any 4 consecutive edges, and the writer at most 1: in any 4
consecutive edges the writer and the reader use at most 3, so an APB access waits at most 3
edges, ``g <= s + 5``, and a ``QRAM_DATA`` read completes by ``s + 7`` (section 11.1). For
example, with ``LAUNCH = 1``, a write at ``W = ta + 4j - 3`` delays ring word ``j`` and a
frame start at ``W`` cuts the cell and resends it: ``W`` the writer, ``W + 1`` free (the
delayed read is withdrawn), ``W + 2`` word 1 of the resend, ``W + 3`` free, ``W + 4`` word
2. At the target clocks the writer uses 13 of every 265 edges (a cell each 530 ns at 100 MHz
is 265 clk edges) and the reader 13 of every frame (64 edges by default): about 25 percent
of the port.

The table RAM has the lookup (priority 1, one read per HDR entry, HDR entries at least 5
edges apart) and APB (priority 2): an APB table access waits at most 1 edge.

11. Registers
=============

11.1 Access timing
------------------

A transfer whose setup edge is ``s`` (``psel(s) = 1``, ``penable(s) = 0``) completes at
edge ``w``, ``pready(w) = 1``; ``pready`` is 0 at every other edge. Register accesses
complete at ``w = s + 3``. RAM accesses (reads of ``TBL_DATA0``, ``TBL_DATA1`` and
``QRAM_DATA``, writes of ``TBL_DATA1``) complete at ``w = g + 2``, where ``g >= s + 2`` is the first edge from
``s + 2`` at which the datapath leaves the port free (``w = s + 4`` when it is free).

* A write completing at ``w`` takes effect at ``w``: the register holds the new value at
  ``w + 1``. A RAM write happens at ``g``.
* A read completing at ``w`` returns a register as it was after edge ``w - 2`` (updates at
  ``w - 2`` or earlier are seen, later ones not); a RAM read returns the word at ``g``.
* A write and a hardware update of the same register at the same edge: the write applies
  first, the update to the written value. A counter cleared at the edge of an increment
  holds 1; a status bit written 1 at the edge it is set stays 1.
* ``PSLVERR`` answers an unaligned address (``paddr[1:0] != 0``), an unmapped address, a
  write to a read-only register (RO); such a write changes nothing, such a read returns 0
  and moves no address. ``prdata`` is 0 at the completion of a write or an error.
* ``irq(t + 1) = |(STATUS(t) & IRQ_EN(t))`` in register terms: ``irq`` follows its inputs by
  one edge.

11.2 Map
--------

All registers are 32 bits; bits not listed read 0 and ignore writes. RO: read only (a write
is an error); RW: read back as written (masked to the fields); W1C: write 1 to clear; WC: a
counter that any write clears.

.. table:: Register map

   ======== ================= ====== ============ ================================================
   address  name              acc.   reset        fields
   ======== ================= ====== ============ ================================================
   0x000    ``ID``            RO     0x1C01_0100  31:16 block code 0x1C01, 15:8 major 1, 7:0 minor 0
   0x004    ``CTRL``          RW     0x0000_0006  0 ``ENABLE``, 1 ``HEC_CORRECT``, 2 ``DEPLOY``
                                                  (0 4x4 element, 1 16x16 fabric), 7:4 ``PORT``
   0x008    ``STATUS``        W1C    0            section 12
   0x00C    ``IRQ_EN``        RW     0            10:0, one per ``STATUS`` bit
   0x010    ``LAUNCH``        RW     6            7:0 ``LAUNCH``
   0x014    ``ACK``           RW     37           7:0 ``ACK``
   0x018    ``FRAME_LEN``     RW     64           15:0 programmed frame length
   0x01C    ``RETRY_LIMIT``   RW     0            7:0 retries per cell, 0 = no limit
   0x020    ``CLP_TH``        RW     0x0000_FFFF  7:0 high queue, 15:8 low queue: selective
                                                  discard at ``fill >= CLP_TH``
   0x024    ``STATE``         RO     0x0000_0000  0 ``HEC_DETECT`` (mode, 1 = DETECTION), 1
                                                  ``IN_FLIGHT``, 2 ``OFFER`` (``cell_valid``),
                                                  3 ``OFFER_PRIO`` (0 while ``OFFER`` is 0),
                                                  15:8 high fill, 23:16 low fill
   0x028    ``MISS_HDR``      RO     0            31:0 header of the last miss, after correction
   0x02C    ``TBL_ADDR``      RW     0            ``TBL_AW``-1:0 table index of the next access
   0x030    ``TBL_DATA0``     RW     --           entry bits 31:0 (section 7.2)
   0x034    ``TBL_DATA1``     RW     --           entry bits 63:32
   0x038    ``QRAM_ADDR``     RW     0            ``QRAM_AW``-1:0 queue RAM word address
   0x03C    ``QRAM_DATA``     RO     --           queue RAM word at ``QRAM_ADDR``
   0x040    ``RX_CELLS``      WC     0            counters, section 13
   ...      ...
   0x07C    ``RX_ORPHAN``     WC     0
   ======== ================= ====== ============ ================================================

Addresses from 0x080 up and every hole are unmapped. ``CTRL`` resets with ``HEC_CORRECT``
and ``DEPLOY`` set (the 16x16 fabric) and ``ENABLE`` clear; ``LAUNCH``, ``ACK`` and
``FRAME_LEN`` reset to the fabric defaults of the fabric link specification. A reset
``CLP_TH`` of 255 per queue never discards (fills are at most 128).

*Table access.* A write of ``TBL_DATA0`` stores its word in a staging register (no RAM
access). A write of ``TBL_DATA1`` writes ``{TBL_DATA1, staging}`` (bits 30:29 dropped) into
the entry at ``TBL_ADDR`` and then increments ``TBL_ADDR``. A read of ``TBL_DATA0`` or
``TBL_DATA1`` reads the entry at ``TBL_ADDR`` from the RAM and returns its half; a read of
``TBL_DATA1`` then increments ``TBL_ADDR``. The increment wraps modulo ``2^TBL_AW`` and takes
effect at the completion edge. So an entry is written as DATA0, DATA1 and read as DATA0,
DATA1, and a run of entries follows with no address write. The staging register is not
reset and not readable.

*Queue RAM access.* A read of ``QRAM_DATA`` reads the word at ``QRAM_ADDR`` and increments
``QRAM_ADDR``, wrapping modulo ``2^QRAM_AW``. The window is for diagnosis: words never
written (slots not yet used, words 13 .. 15 of every slot, the words beyond the slots) read
undefined data, and software cannot write the queue RAM.

.. table:: Counters, 0x040 .. 0x07C (section 13)

   ======= ================= ======= ================= ======= =================
   address name              address name              address name
   ======= ================= ======= ================= ======= =================
   0x040   ``RX_CELLS``      0x054   ``UNASSIGNED``    0x068   ``QUEUED``
   0x044   ``RX_SHORT``      0x058   ``MISS``          0x06C   ``LAUNCHED``
   0x048   ``RX_LONG``       0x05C   ``QDROP_HI``      0x070   ``DELIVERED``
   0x04C   ``HEC_ERR``       0x060   ``QDROP_LO``      0x074   ``RETRIES``
   0x050   ``HEC_CORR``      0x064   ``CLP_DROP``      0x078   ``RETRY_DROPS``
   ..      ..                ..      ..                0x07C   ``RX_ORPHAN``
   ======= ================= ======= ================= ======= =================

12. Status and interrupts
=========================

Sticky, cleared by writing 1. A cell event sets its bit at the edge its counter counts
(``J + 1``, section 15); ``CFG_ERR`` and ``CUT`` are set one edge after the transmitter's
level or pulse; ``LINE_OVF`` two edges after the synchronized toggle changes (the change is
registered once in the crossing-reset domain first, section 14). No reset sets a ``STATUS``
bit. ``irq`` is
``STATUS & IRQ_EN`` non-zero, registered.

.. table:: ``STATUS`` (0x008) and ``IRQ_EN`` (0x00C)

   ===== ================ ==================================================================
   bit   name             set by
   ===== ================ ==================================================================
   0     ``CFG_ERR``      ``lnk_tx_cfg_err`` high (invalid link settings)
   1     ``RX_LEN``       a short or a long cell
   2     ``HEC_ERR``      a cell discarded for its HEC
   3     ``HEC_CORR``     a header corrected
   4     ``MISS``         a table miss (``MISS_HDR`` loaded at the same edge)
   5     ``QDROP``        a cell dropped for a full queue, either priority
   6     ``CLP_DROP``     a cell dropped by selective discard
   7     ``RETRY_DROP``   a cell dropped at the retry limit
   8     ``CUT``          ``lnk_tx_cut``: a frame start cut a launched cell
   9     ``LINE_OVF``     an octet lost at the full crossing FIFO (section 4)
   10    ``ORPHAN``       an orphan octet
   ===== ================ ==================================================================

13. Counters
============

32 bits, saturating at 0xFFFF_FFFF, cleared by any write to their address; reset 0. Each
counts once per event, one edge after the judge edge of the entry that decides it (cell
counters) or one edge after the transmitter's pulse (link counters).

.. table:: What counts

   =============== ======================================================================
   counter         counts
   =============== ======================================================================
   ``RX_CELLS``    cells of exactly 53 octets (section 5)
   ``RX_SHORT``    cells of fewer than 53 octets
   ``RX_LONG``     cells of more than 53 octets
   ``HEC_ERR``     cells of 53 octets discarded for their HEC
   ``HEC_CORR``    cells of 53 octets whose header (or HEC) was corrected
   ``UNASSIGNED``  unassigned and idle cells dropped
   ``MISS``        table misses
   ``QDROP_HI``    cells for the high queue dropped because it was full
   ``QDROP_LO``    cells for the low queue dropped because it was full
   ``CLP_DROP``    cells dropped by selective discard, either queue
   ``QUEUED``      cells committed to a queue
   ``LAUNCHED``    ``lnk_tx_launch`` pulses (resends included)
   ``DELIVERED``   ``lnk_tx_delivered`` pulses
   ``RETRIES``     ``lnk_tx_retry`` pulses (a cut is one)
   ``RETRY_DROPS`` ``lnk_tx_dropped`` pulses
   ``RX_ORPHAN``   orphan octets (section 5)
   =============== ======================================================================

Identities, without clears or saturation, since reset and after the traffic has drained
(no octet in the crossing, no entry in the pipeline, no cell queued)::

   RX_CELLS = HEC_ERR + UNASSIGNED + MISS + CLP_DROP + QDROP_HI + QDROP_LO + QUEUED
   QUEUED   = DELIVERED + RETRY_DROPS
   LAUNCHED = DELIVERED + RETRY_DROPS + RETRIES

While cells are queued, ``QUEUED - DELIVERED - RETRY_DROPS`` is the sum of the two fills,
and ``LAUNCHED - DELIVERED - RETRY_DROPS - RETRIES`` is ``STATE.IN_FLIGHT``, except right
after the edge of a commit, a launch or a result, where the fill or ``STATE.IN_FLIGHT`` has
changed and its counter follows one edge later. The identities hold across resets of
``line_rst_n`` alone: a cell that such a reset abandons (section 14) counts nothing, so it
enters no identity; one that it keeps is counted as any other.

14. Reset
=========

Either reset may be asserted at any time, alone or with the other, with any overlap; each
is released synchronously to its own clock by the integrator, as for the element. There is
no minimum low time in clock cycles: every flop that a reset touches clears asynchronously,
so a low pulse that meets the flops' minimum asynchronous reset pulse width takes full
effect, and the crossing resets stay low for ``IPC_SYNC_STAGES + 1`` edges of their own
clocks after it (below). The two resets need not overlap.

14.1 Reset domains
------------------

::

   rst_n ------+------------------------------------------> clk state (own reset)
               |
               +--[&]--+--> reset sync (clk), flop, AND with the pins
   line_rst_n -----^   |    IPC_SYNC_STAGES, sync_in = 1
                       |       --> xfr_clk_rst_n:  FIFO read side, delineation (n, skip),
                       |           entry valid of stage s0, overflow synchronizer, previous
                       |           value, event
                       +--> reset sync (line_clk), flop, AND with the pins
                            IPC_SYNC_STAGES, sync_in = 1
                               --> xfr_line_rst_n: UTOPIA receiver, ENABLE synchronizer,
                                   overflow toggle, FIFO write side

.. table:: What each reset clears

   ================== ============================================================================
   cleared by         state, and its reset value
   ================== ============================================================================
   ``rst_n``          registers, counters, ``STATUS``, ``STATE``, ``MISS_HDR``, the I.432 mode,
                      the queues (head, tail, fill), the offer, the transmitter, the pipeline
                      stages s1 .. s7 and the judge's open cell: as sections 11 to 13
   the crossing       both sides of the crossing FIFO (empty); delineation (``n = 0``,
   reset of each      ``skip = 1``) and the valid bit of the entry it emits (no entry); the
   domain: low while  overflow toggle, its synchronizer, previous value and event flop (0); the
   either pin is low  UTOPIA receiver (``utp_rx_enb_n = 1``, ``exp``, ``cnt`` and the push 0,
                      no transfer) and the ``ENABLE`` synchronizer (0)
   nothing (data)     table RAM, queue RAM, FIFO words, the entries' data fields, the packing
                      registers
   ================== ============================================================================

The crossing reset of a domain (``xfr_clk_rst_n``, ``xfr_line_rst_n``) is a flop behind the
reset synchronizer, so that the synchronizer's last stage drives one flop, ANDed with
``rst_n & line_rst_n``, so that it is low as a level whenever a pin is low, also before any
edge has loaded the flop (a pin low from power-up has no falling edge); synchronizer and
flop clear with the pins. It falls at the
instant either pin falls and rises at the ``(IPC_SYNC_STAGES + 1)``-th edge of its own clock
at which both pins are high; the flops behind it first load at the next edge. With ``u1``
the first ``line_clk`` edge and ``t1`` the first ``clk`` edge at which both pins are high
after the last low one, the line side holds its reset values up to edge ``u1 + 2`` and
follows the cycle model of section 3.2 from ``u1 + 3``; the clk side's crossing state from
``t1 + 3``. Against a domain's own reset released at ``u1`` or ``t1``, the crossing reset
adds ``IPC_SYNC_STAGES + 1`` (3) edges: the line side starts 3 line edges later than its
pin, the FIFO read side and delineation 3 clk edges later than the rest of ``clk``. Since
the ``ENABLE`` synchronizer restarts from 0 with the line side, with ``CTRL.ENABLE`` set its
``en`` is 1 from ``u1 + 5``, and the first transfer can drive ``utp_rx_enb_n`` low at ``u1 +
6`` at the earliest.

Both FIFO sides and both overflow flops are always cleared together (at the same instant)
and released in either order, so the FIFO's rule of both resets asserted together (library
specification, "Reset") holds whatever the pins do, its pointers stay consistent, and the
toggle never jumps: a reset never sets ``STATUS.LINE_OVF``.

14.2 ``line_rst_n`` alone: a PHY reset
--------------------------------------

The ``clk`` side keeps everything that is not crossing: registers (``CTRL.ENABLE`` stays
set), counters, ``STATUS``, ``MISS_HDR``, the table, the queues and every cell in them, the
I.432 mode, the offer and the cell in flight. The transmitter goes on launching and
retrying. The crossing reset abandons:

* the words in the FIFO, unread;
* the open cell of delineation (its octets up to the reset), and the entry in stage s0;
* on the line side, the transfer in progress: ``utp_rx_enb_n`` rises at once
  (asynchronously, so the PHY sees it at its next edge or, in silicon, the one after). The
  PHY keeps the rest of the cell (U7). A ``clk`` reset alone raises ``utp_rx_enb_n`` in the
  same way, at an arbitrary point of the ``line_clk`` cycle: the PHY, still running, must
  tolerate that one change of RxEnb* inside its setup and hold window (it then sends one
  octet more or less of the cut cell, which the IPC discards either way).

After release, the receiver waits for ``utp_rx_clav`` with ``en`` as section 14.1 says, and
delineation discards, uncounted, every word before the first one with a start flag
(``skip``): the rest of a cell that the reset cut, and the octets a PHY that has been reset
too may or may not send. The next cell whose first octet carries ``utp_rx_soc`` is received
normally; so is every later one.

*Which cells survive.* Each outcome of section 5 (a cell of 53 octets, a short cell, a long
cell, an orphan octet) is decided by one octet, its *deciding octet*: the 53rd with
``last = 1`` (end of a transfer), otherwise the next word (the next cell's first octet, a
54th octet), for a short cell the next start flag, for an orphan the octet itself. Let
``ud`` be the line edge at which the deciding octet is on ``utp_rx_data`` and ``F`` the
instant the reset falls. With ``f(line_clk) <= f(clk)``:

.. table:: Outcome of a cell or event around a reset of ``line_rst_n`` alone

   ==================================================== ==============================================
   reset fall ``F``                                     the cell or event
   ==================================================== ==============================================
   more than 9 line periods after edge ``ud``           kept: judged and counted exactly as sections
                                                        8 and 13 say (a queued cell is launched and
                                                        delivered as any other)
   between the two                                      either kept, as above, or abandoned, as
                                                        below; never anything else
   half a line period or more before edge ``ud``        abandoned: no counter, no ``STATUS`` bit, no
                                                        queue slot, no ``MISS_HDR``, no mode change
   ==================================================== ==============================================

For a cell of 53 octets whose 53rd octet is on the bus at ``u53``, ``ud`` is ``u53`` or
``u53 + 1``: it is certainly kept when ``F`` is more than 10 line periods after ``u53`` and
certainly abandoned when ``F`` is half a line period or more before ``u53``. The bound:
the deciding word is pushed at ``ud + 1``, read on ``clk`` at ``R`` no later than one line
period and 5 clk periods after ``ud`` (6 in silicon, section 15), and taken from stage s0
into s1 at ``R + 1``; an entry in s1 is beyond the crossing reset, and 7 clk periods are at
most 7 line periods: 8 line periods, and one more for the reset's own path. A cell is kept if and only if its END (or DATA with END) entry has left
stage s0 before the crossing reset falls.

An abandoned cell is not counted anywhere, not even as short: the clk side never judged
it. Its entries that had passed stage s0 (its header, some data words) reach the judge with
no END; an admitted one writes words into its queue's tail slot, which is not committed and
is written again by the next admitted cell, as for a short cell (section 8.2). Cells in the
queues, and cells whose END had left stage s0, are never lost by a line reset. No cell is
invented, duplicated or malformed: a cell is committed only with its 53 octets read in order
from one start flag, after the last crossing reset; the FIFO's pointers never jump; a cell
is read from the FIFO once, and the PHY sends each octet once.

14.3 ``rst_n`` alone: a switch-side reset
-----------------------------------------

``rst_n`` clears all ``clk`` state as section 14.1 says: registers at their reset values
(``CTRL.ENABLE`` 0), counters and ``STATUS`` 0, queues empty, the mode CORRECTION, the
transmitter in its reset state (``data_out`` 0x00). Through the crossing reset it also
clears the line side: the transfer in progress stops at once, as in section 14.2, and no
transfer starts before software sets ``CTRL.ENABLE`` again (the ``ENABLE`` synchronizer is
cleared too, so no stale enable starts one). Every cell inside the block is lost: queued, in
the pipeline, in the crossing, being received; the counters restart from 0, so none of
them counts. A cell that the PHY holds and has not begun to transfer stays in the PHY and is
received normally once ``CTRL.ENABLE`` is set; the rest of a cell that the reset cut is
discarded up to the first start flag, uncounted.

14.4 Both resets, any overlap
-----------------------------

The crossing resets are low from the first fall of either pin to their release after the
later rise, so the block behaves as for one reset that lasts that long: the ``clk`` state is
cleared if ``rst_n`` was low at any moment (section 14.3), kept otherwise (section 14.2).
With both asserted together (the usual power-up reset) every cell is lost; after release no
transfer starts before ``CTRL.ENABLE`` is set, and nothing is launched before a frame start.

14.5 Integration
----------------

* Release each pin synchronously to its own clock, as for the element. The clk state leaves
  reset at the first ``clk`` edge with ``rst_n`` high; the crossing parts follow
  ``IPC_SYNC_STAGES + 1`` edges later in each domain. ``line_rst_n`` enters only the two reset
  synchronizers; its paths to ``clk`` flops, and those of ``rst_n`` to ``line_clk`` flops,
  end at a reset synchronizer's asynchronous clear and are asynchronous by design (the
  block's timing constraints declare them false once the reset trees are built).
* A PHY reset needs ``line_rst_n`` alone: the configuration, the table and the queued cells
  stay, and the block resumes at the PHY's first start flag. Cells cut by it are lost and
  uncounted; software that needs their number compares ``RX_CELLS`` with the PHY's own count.
* Enable the output side (the output port controllers' receivers) before setting
  ``CTRL.ENABLE``, or program a non-zero ``RETRY_LIMIT``: a cell sent to an output that never
  acknowledges is otherwise retried for ever (section 16).

15. Latencies and comparison for models and benches
===================================================

Fixed latencies on ``clk``, from the edge ``R`` at which a FIFO word is read (section 5):

.. table:: Pipeline latencies

   ================================================= ==========================================
   event                                             edge
   ================================================= ==========================================
   judge edge ``J`` of the entry the word makes      ``R + 8``
   table RAM read of an HDR entry                    ``R + 5``
   queue RAM write of an admitted cell's word        ``J + 1``
   commit (fill and tail updated, seen from)         ``J`` (``J + 1``)
   I.432 mode (``STATE.HEC_DETECT``) after a cell    ``J`` (read back from ``J + 2``)
   of 53 octets
   counters and ``MISS_HDR`` of a cell               ``J + 1`` (read back from ``J + 3``)
   ``STATUS`` bit of a cell event                    ``J + 1``
   first selection that can offer a committed cell   ``J + 1`` (no cell offered or in flight)
   link counters after a transmitter pulse at ``p``  ``p + 1``
   ================================================= ==========================================

From the line pins: an octet on ``utp_rx_data`` at line edge ``u`` is read on ``clk`` at
``R`` between ``u + 1`` line periods plus 3 clk periods and ``u + 1`` line periods plus 5 clk
periods (one more in silicon). A cell's counters therefore change within 2 line periods plus
14 clk periods after its deciding octet (its 53rd with ``last``, or the next cell's first).

What a model may compare, and at which granularity:

* **Link bytes, exactly per launch.** Every launch carries the fabric cell of section 3 of
  the fabric link specification for the cell at the head of its queue: routing byte from
  ``DEST``, ``PRIO`` and ``CTRL.DEPLOY``, tag from the cell's source port (``CTRL.PORT`` at
  its first offer, section 9.1) and ``PRIO``, the translated header, the 48 payload octets
  in order, the link CRC. A resend repeats its cell.
* **Order.** Per queue, cells leave in the order they were committed; each committed cell is
  launched until delivered or dropped at the retry limit. Across queues the rule of section
  9.2 holds at the selection edges; a model that does not track clk edges checks, while
  the settings are valid and not written and frames of one length ``L`` run that cut no
  cell, that no low cell is launched in a frame whose offer edge came at least ``L + 4``
  edges after the commit of a high cell that was still queued and not in flight.
* **Counters and status, after the traffic drains**, exactly; the identities of section 13
  at any quiet point.
* **Drops for full queues and selective discard, exactly**, while nothing leaves the queues
  (``frame_start`` held low or no acknowledgement with ``RETRY_LIMIT = 0``): each fill is
  then the number of cells queued for it.
* **HEC mode** across cells: exact at cell granularity from the sequence of cells of 53
  octets.
* **Line side, exactly per edge**: ``utp_rx_enb_n`` from the cycle model of section 3.2,
  with the release of section 14.1 after every reset of either pin.
* **Around a reset of one domain alone.** ``line_rst_n`` alone: every cell and event keeps or
  loses its count by the table of section 14.2, exactly outside its window and either way
  inside it; every other counter, the registers, the queues and the link are unaffected, so
  the comparison goes on through the reset. ``rst_n`` alone: the clk side restarts from its
  reset values and the line side from its crossing reset; the PHY's unstarted cells follow
  once ``CTRL.ENABLE`` is set. In both, no ``STATUS`` bit is set by the reset itself, and no
  cell is delivered that the PHY did not send whole, twice, or altered.

16. Error cases
===============

.. table:: Error cases and their response

   ============================================ ===========================================
   case                                         response
   ============================================ ===========================================
   short cell (a start flag before octet 53)    dropped, ``RX_SHORT``, ``STATUS.RX_LEN``;
                                                not HEC checked, no mode change
   long cell (a 54th octet without start flag)  dropped, ``RX_LONG``, ``STATUS.RX_LEN``;
                                                later octets up to the next start flag
                                                belong to it
   octets before any start flag                 discarded, ``RX_ORPHAN``, ``STATUS.ORPHAN``
   HEC error (section 6.2)                      dropped, ``HEC_ERR``, ``STATUS.HEC_ERR``
   HEC single-bit error, corrected              passes on, ``HEC_CORR``, ``STATUS.HEC_CORR``
   unassigned or idle cell                      dropped, ``UNASSIGNED`` (no status: normal
                                                traffic on an idle line)
   table miss                                   dropped, ``MISS``, ``MISS_HDR``,
                                                ``STATUS.MISS``
   selective discard                            dropped, ``CLP_DROP``, ``STATUS.CLP_DROP``
   full queue                                   dropped, ``QDROP_HI`` or ``QDROP_LO``,
                                                ``STATUS.QDROP``
   negative acknowledgement or cut              retried, ``RETRIES``; a cut also
                                                ``STATUS.CUT``
   retry limit reached                          dropped, ``RETRY_DROPS``,
                                                ``STATUS.RETRY_DROP``
   an output that never acknowledges (an        with ``RETRY_LIMIT = 0`` (the reset value:
   output port controller not yet enabled)      no limit) the head cell is retried in every
                                                frame for ever and every cell behind it in
                                                its queue waits; ``RETRIES`` and
                                                ``LAUNCHED`` rise by one a frame,
                                                ``DELIVERED`` stays, the fill stays and
                                                arriving cells fill the queue and are
                                                dropped (``QDROP_HI``, ``QDROP_LO``); a high
                                                head also blocks the low queue
   invalid link settings                        nothing launched, ``STATUS.CFG_ERR``; queued
                                                cells wait, arriving cells fill the queues
   ``f(line_clk) > f(clk)``                     octets lost, ``STATUS.LINE_OVF``
   PHY that breaks U1 to U4                     octets taken as the cycle model says; the
                                                cells come out short, long or orphan
   APB: unaligned, unmapped, write to RO        ``PSLVERR``, no effect
   ``ENABLE`` cleared                           the line side finishes the cell in
                                                progress and starts no transfer; the offer
                                                is withdrawn at its next selection edge; a
                                                cell in flight completes
   reset of either domain alone, or of both     defined (section 14): ``line_rst_n`` alone
   with any overlap                             keeps the ``clk`` state and the queued cells
                                                and abandons, uncounted, the cells still
                                                crossing; ``rst_n`` alone clears ``clk`` and
                                                the line side's transfer; no reset sets a
                                                ``STATUS`` bit
   ============================================ ===========================================

17. Microarchitecture
=====================

.. table:: Units

   ==================== ==========================================================================
   unit                 content
   ==================== ==========================================================================
   ``ucs_ipc_utp_rx``   ``line_clk``: input registers, enable count, FIFO write, overflow toggle,
                        all on the line side's crossing reset
   ``ucs_ipc_delin``    ``clk``: FIFO read, delineation, header and word packing, entries; state
                        and entry valid on the clk side's crossing reset
   ``ucs_ipc_hec``      CRC-8 in two stages of two octets, syndrome, 40-way single-bit match,
                        corrected header, unassigned flag, table index
   ``ucs_ipc_lookup``   table RAM (``ucs_lib_ram_sp``, 62 bits), lookup/APB port arbitration, hit
                        compare, translated header
   ``ucs_ipc_judge``    order of judgement, I.432 mode, admission, queue RAM writes, commit,
                        counter events, ``MISS_HDR``
   ``ucs_ipc_queue``    queue RAM (``ucs_lib_ram_sp``, 32 bits), port arbitration (writer, link
                        reader, APB), head/tail/fill per queue, slot destinations
   ``ucs_ipc_tx``       offer selection, each queue head's source port, head word and ring
                        prefetch, byte output register, ``ucs_lnk_tx``
   ``ucs_ipc_regs``     APB3 slave, registers, counters, status, ``irq``, RAM access sequencing
   ``ucs_ipc``          top: the units, ``ucs_lib_async_fifo``, four ``ucs_lib_sync`` (``ENABLE``,
                        overflow toggle, the two reset synchronizers), the crossing resets'
                        flops, the overflow event flop
   ==================== ==========================================================================

The pipeline from the FIFO read to the judge has eight stages (delineation register, CRC of
octets 1-2, syndrome, single-bit match, corrected header and index, table read, table word
register, hit and translation); every entry passes through all of them, so the entries of a
cell stay in order and the judge sees one entry per edge at most. Counters take the
registered event; the incrementer and the all-ones test of the counter's own value run side
by side. The APB read takes a one-hot word select registered at the decode edge and an
AND-OR over the 32 words at the next edge. Every stage holds one 32-bit compare or about ten gate levels for 500 MHz.

*Reset-domain crossings.* The line side has no flop on ``line_rst_n`` alone: all of it is on
its crossing reset. On ``clk``, only two single bits pass from a flop on the crossing reset
to a flop on ``rst_n``: the entry valid of stage s0 into stage s1, and the overflow event
into ``STATUS.LINE_OVF``. At the asynchronous fall of the crossing reset each of those two
flops sees the old value or 0, so the entry in s0 goes on whole or is lost whole, and an
overflow being reported at that moment is reported or not; the entry's other fields are on
no reset and do not change at the fall. (A flop that samples a bit at the instant it
changes is metastable for a moment; this happens once per reset, on one flop, with a clk
period to resolve.) The only flop on ``rst_n`` that feeds a crossing-reset flop is
``CTRL.ENABLE``, into the first stage of its synchronizer, which is a crossing and is
cleared with it, since a fall of ``rst_n`` clears both domains' crossing resets.

18. Bound checkers
==================

``rtl/checkers/ucs_ipc_bind.sv`` binds into every instance; ``rtl/checkers/ipc_checkers.f``
lists these checkers with the library checkers of the cells the block uses
(``ucs_lib_sync``, ``ucs_lib_async_fifo``, ``ucs_lib_ram_sp``, ``ucs_lib_crc8``) and the
transmitter's (``ucs_lnk_tx_chk``), each with its bind file, so a bench needs that list
alone.

.. table:: Checker assertions

   ============================== =================================================================
   assertion                      what
   ============================== =================================================================
   ``ucs_apb_chk``                APB3 protocol on the top's slave port (master and slave sides); a
                                  check that looks one edge back is not judged across a reset
                                  pulse that falls and rises between two edges
   ``a_utp_cnt_range``,           line side: the enable count within 0 .. 53, the enable low only
   ``a_utp_enable_has_count``     inside a cell
   ``a_utp_octet_after_enable``,  an octet is taken exactly one edge after a low enable, and
   ``a_utp_push_after_octet``     pushed at the next edge
   ``a_utp_start_on_clav``,       the enable falls only on ``utp_rx_clav`` with ``ENABLE`` at a cell
   ``a_utp_stop_at_boundary``     boundary, or on an octet with ``utp_rx_soc``, which starts a cell
                                  wherever it comes (section 3.1); it rises only after a cell's
                                  53rd enable
   ``a_que_fill_range``,          queues: fill within ``0 .. SLOTS``, head and tail inside their
   ``a_que_ptr_range``            slot range
   ``a_que_fill_hi_ptrs``,        fill equal to the pointer distance modulo the slots
   ``a_que_fill_lo_ptrs``
   ``a_que_no_pop_empty``,        no pop of an empty queue, no commit to a full one
   ``a_que_no_commit_full``
   ``a_que_one_user``             one user of the queue RAM port per edge (the grants exclude
                                  each other by construction; the assertion states the invariant)
   ``a_que_read_spacing``         link reads of the queue RAM at least two edges apart
                                  (section 9.4)
   ``a_que_port_three_of_four``   the writer and the link reader use at most 3 of any 4
                                  consecutive edges (section 10)
   ``a_que_write_spacing``        queue RAM writes at least four edges apart (section 10)
   ``a_que_apb_served``           the APB window gets the port within three edges
   ``a_tx_head_byte_own_cell``,   every byte the transmitter takes comes from the head word or
   ``a_tx_ring_byte_own_word``    ring entry that holds that word of the cell in flight (a shadow
                                  fed by the grants and landings, naming a cell by its slot and
                                  the pops of that slot before its read)
   ``a_tx_cut_no_read``,          no queue RAM read at a cut's result edge; after the cut the
   ``a_tx_cut_ring_stops``        next ring read is word 1 of a new launch, none of the cut
                                  launch's (section 9.4, "Cut")
   ``a_tx_offer_held_in_flight``  the offer's valid, priority, slot, destination and ``cell_new``
                                  do not change from a launch to its result (``cell_src``: the
                                  transmitter's checker)
   ``a_tx_new_only_over_retry``   ``cell_new`` is offered only while the transmitter holds a
                                  retried cell
   ``a_xrst_clk_on_pins``,        the crossing reset of each domain is low at every edge of its
   ``a_xrst_line_on_pins``        clock at which either pin is low
   ``a_xrst_clk_release``,        and rises only after both pins were high at the
   ``a_xrst_line_release``        ``IPC_SYNC_STAGES + 1`` edges before
   ``a_dln_entry_after_soc``      delineation emits no entry (not even an orphan) before it has
                                  read a start flag since the clk side's crossing reset
   ``a_jdg_words_in_order``,      at the judge, the data entries of a cell carry words 1, 2, ..
   ``a_jdg_commit_whole``         12 in order after its header, and a cell is committed only
                                  with all twelve: no cell mixed from two, cut or padded by a
                                  reset
   ============================== =================================================================

The transmitter's own checker adds the link rules: the offer held from its offer edge, every
byte of the fabric cell, the results.

19. Checks
==========

``ucs_ipc`` is a lint and elaboration top of ``tests/cases/ipc.configs`` at its default
parameters (``make lint.verilator.top.ucs_ipc lint.slang.top.ucs_ipc elab.top.ucs_ipc``);
Verible's format check covers its files.

Synthesis and floorplan with the stock flow: ``make synth-ipc`` (``flow/ipc/``), at the
default parameters with the crossing resets of section 14 and three ``fakeram7_256x32``
macros, printed 9,087 cells; worst setup slack on ``clk`` +500.1 ps (WC) and +732.4 ps (BC),
on ``line_clk`` +1,800.5 and +1,910.6 ps; worst hold slack on ``clk`` +47.3 ps (WC) and
-2.3 ps (BC, into a RAM macro), on ``line_clk`` +67.2 and +28.7 ps. The paths are timed on the
floorplan (no wires, before clock tree synthesis and hold repair); the resets are not timed
before placement, so the false paths of section 14.5 were not exercised. No layout has been
run for this block: ``make pnr`` lays out the element and the fabric only.

The block's reference model and benches are written from this specification alone: the block
bench (``tests/cases/ipc.list``, ``make test-ipc``) compares the line-side enable at every
line edge and the link, ``irq`` and every APB response (read data wherever this specification
defines it) at every clk edge with the model, at four parameter sets and four clock ratios;
the system bench (``tests/cases/ipc_sys.list``) puts controllers in front of an element and of
the 16x16 fabric and checks every cell end to end.

20. Assumptions
===============

.. table:: Choices this specification makes

   ==== ============================================================ ============================================
   id   choice                                                       reason
   ==== ============================================================ ============================================
   U1   an octet is valid one edge after a low ``utp_rx_enb_n``, and UTOPIA Level 1's receive timing; the IPC
        only then                                                    knows from its own enable which edges carry
                                                                     data
   U2   a transfer starts on ``utp_rx_clav`` high, the first octet   the cell-level handshake: clav announces a
        two edges later                                              complete cell
   U3   53 enables per cell, no pause inside a cell                  cell-level handshake; the PHY holds a whole
                                                                     cell
   U4   ``utp_rx_clav`` sampled with the 52nd octet decides a back-  the enable for the next cell's first octet
        to-back cell                                                 must leave the flop at the 53rd's enable
   U5   a start flag realigns the enable count                       a PHY that slips recovers within one cell
   U6   no RxPrty                                                    optional in Level 1; the HEC protects the
                                                                     header, the link CRC the fabric
   U7   a PHY whose transfer the enable pauses keeps the rest of     UTOPIA Level 1: the ATM layer may pause a
        the cell and sends it when enabled again (without a start    transfer; only a reset pauses one here
        flag)
   I1   delineation by start flags, a complete cell at the next      a long cell is only known at its 54th octet;
        start flag or at ``last``                                    ``last`` keeps a cell at the end of a
                                                                     transfer from waiting
   I2   the I.432 mode changes only on cells of 53 octets            a short cell has no trustworthy header
   I3   the mode follows the diagram also with correction off        a defined mode when correction is turned on
   I4   direct-mapped table, index of low VPI and VCI bits           one RAM read per cell, no search
   I5   selective discard judged before the full queue, ``fill >=``  the threshold is the lower bound; a full
        threshold                                                    queue drops anyway
   I6   admission at the HDR entry, counters at END or ABORT         the slot must be known before the payload;
                                                                     the order of judgement needs the length
   I7   offer changes only at selection edges (section 9.2)          the transmitter's offer edge is not
                                                                     announced; a changed offer after it would
                                                                     launch the wrong cell's bytes
   I8   a replaced cell's retry count starts again                   the transmitter forgets it (cell_new);
                                                                     keeping a count would need a per-cell field
   I9   slot destinations in flops beside the pointers               the offer needs the destination before any
                                                                     RAM read
   I10  writer first at the queue RAM port                           its entries come at a fixed rate and may not
                                                                     wait; the reader has slack, APB waits
   I11  ``f(line_clk) <= f(clk)``                                    the clk side reads one octet per edge and
                                                                     never stalls
   I12  one crossing reset per domain on ``rst_n & line_rst_n``,     both FIFO sides and both overflow flops are
        asynchronous fall, release through a reset synchronizer      always cleared together, so either pin alone
                                                                     is safe; the rest of ``clk`` keeps its own
                                                                     reset, so a PHY reset keeps configuration
                                                                     and queues
   I13  after a crossing reset, words before the first start flag    they are the rest of a cell that the reset
        are discarded uncounted                                      cut, not an error of the PHY
   I14  a cell abandoned by a line reset counts nothing              the clk side never judged it; counting it
                                                                     short would report a PHY reset as a line
                                                                     error
   ==== ============================================================ ============================================
