=====================================================
ucalegon-switch: cell traffic checker (``ucs_tchk``)
=====================================================

:Scope: ``ucs_tchk``, the traffic checker that brings up a rebuilt 16x16 fabric (or a 4x4
        element) together with the traffic generator ``ucs_tgen``: one receiver and one
        verifier per fabric output link, programmable acknowledgement patterns, loss,
        order, corruption, misroute and latency.
:Related: the element's specification (ucalegon-switch: switching element and fabric),
          sections "Frame timing", "Arbitration" and "The 16x16 fabric"; the fabric link
          specification (ucalegon-switch: fabric cell, link protocol, transmitter and
          receiver), sections "Fabric cell", "Link timing" and "ucs_lnk_rx: fabric-link
          receiver"; the traffic generator's specification (ucalegon-switch: cell traffic
          generator), section "Test cell"; the library specification (ucalegon-switch:
          library cells of the companion blocks), section "ucs_lib_prbs31: PRBS-31 byte
          step".

.. contents::
   :local:
   :depth: 1

1. Overview
===========

The traffic generator puts test cells on the fabric's input links; the checker sits on the
fabric's output links. Each output link has its own ``ucs_lnk_rx`` (the fabric-link
receiver) and its own verifier, which judges every cell the receiver hands over and gives
it exactly one verdict: good, received unacknowledged, or one of eight error classes. A
test cell carries everything needed to judge it on its own: its source and destination,
its priority, a sequence number per flow, the frame number of its first launch and a
payload of PRBS-31 bytes seeded from those fields (generator specification, "Test cell").
The checker regenerates the payload as the bytes arrive, eight bits a cycle, and keeps one
expected sequence number per flow.

* Per link: CRC (the receiver's result), header, PRBS payload, misroute, sequence (in
  order, gap with the number of lost cells, duplicate, old), truncation and stray bytes;
  a counter per verdict; latency in frames (count, minimum, maximum, 64-bit sum).
* Per link an acknowledgement pattern towards the fabric (always, never, ``K`` of every
  ``M`` frames, pseudo-random with a programmable probability from a stated LFSR), held
  for a frame by the receiver, so that the fabric's and the generator's retry paths run.
* A frame counter numbered like the generator's, sticky status with one bit per class, the
  first error's details, an AMBA APB3 register file and one level interrupt.
* One cell per link in every frame, on every link, at 500 MHz.

::

                 +---------------------------------- ucs_tchk -------------------------------------+
                 |   +--------------------------- ucs_tck_link, one per link ------------------+   |
  frame_start -->|-->| ucs_lnk_rx --tag, bytes, results, take, frame--> ucs_tck_vfy --verdict--+ |   |
  data_in[k] --->|-->|     ^  ack_next            frame info, header, misroute, PRBS   |       | |   |
  ack_from_ <----|<--|     +--- ucs_tck_ack (pattern, LFSR)     ucs_tck_seq (flows) <---+       | |   |
  output[k]      |   |                                          ucs_tck_lat (latency) <---------+ |   |
                 |   |                                          ucs_tck_cnt (counters, read mux) <+ |   |
                 |   +--------------------------------------------------------|-------|------------+   |
                 |           verdicts and details of every link               |       | read words     |
                 |   ucs_tck_ferr: first error record  <----------------------+       v                |
  APB3 --------->|   ucs_tck_regs: APB slave, globals, frame number, status, irq, read mux stage 2     |---> irq
                 +------------------------------------------------------------------------------------+

.. table:: Parameter of ``ucs_tchk``

   ============== ======== ========= =====================================================
   parameter      values   default   meaning
   ============== ======== ========= =====================================================
   ``NUM_LINKS``  1 .. 16  16        checked output links; link ``k`` is fabric output
                                     port ``k`` (4x4 element: output ``k``, ``k`` < 4)
   ============== ======== ========= =====================================================

2. Pins
=======

Link ``k`` of the byte bus occupies bits ``8k+7 : 8k``; bit ``k`` of ``ack_from_output``
belongs to link ``k``. Every output is driven straight from a flop. Every input goes
straight into a flop, except ``frame_start``, which also enters the receivers' frame
position logic directly (fabric link specification, "ucs_lnk_rx: fabric-link receiver",
"Pins"); the frame start generator drives it from a flop.

.. table:: ``ucs_tchk`` pins

   ===================== ===== ================ ======= ==========================================
   pin                   dir   width            reset   meaning
   ===================== ===== ================ ======= ==========================================
   ``clk``               in    1                --      switch clock, rising edge
   ``rst_n``             in    1                --      asynchronous assert, active low; released
                                                        synchronously by the integrator, together
                                                        with the generator's
   ``frame_start``       in    1                --      the fabric's frame start ``t0`` (the same
                                                        generator output as the fabric's and the
                                                        traffic generator's)
   ``data_in``           in    8 x NUM_LINKS    --      fabric output link ``k`` (the fabric's
                                                        ``data_out`` of port ``k``)
   ``ack_from_output``   out   NUM_LINKS        0       acknowledgement level of link ``k`` (to the
                                                        fabric's ``ack_from_output`` of port ``k``)
   ``psel``              in    1                --      APB3 select
   ``penable``           in    1                --      APB3 enable (access phase)
   ``pwrite``            in    1                --      APB3 direction, 1 = write
   ``paddr``             in    12               --      APB3 byte address
   ``pwdata``            in    32               --      APB3 write data
   ``prdata``            out   32               0       APB3 read data
   ``pready``            out   1                0       APB3 ready
   ``pslverr``           out   1                0       APB3 error response
   ``irq``               out   1                0       level interrupt: ``STATUS & IRQ_EN``
                                                        non-zero
   ===================== ===== ================ ======= ==========================================

3. Conventions
==============

* Every pin is sampled at rising edges of ``clk``; ``x(t)`` is the value of pin ``x`` at
  edge ``t``. ``Q(c)`` is the content of register ``Q`` in cycle ``c``, the clock period
  after edge ``c``: a register written *at edge* ``w`` holds the new value from ``Q(w)`` on.
  Intervals are half open.
* ``t0(n)`` is the ``n``-th edge with ``frame_start = 1`` after reset, counted from 0.
  Each such edge starts a frame (level sensitive, as in the element).
* ``R`` is the receiver offset ``RX_OFFSET`` latched at a frame start. The receiver's frame
  of a frame start that is not cancelled begins at its boundary ``b = t0 + R``; the
  *take* is the edge ``b - 1``, at which the receiver takes the acknowledgement for the
  frame; the receiver frame runs to the next boundary ``b'``, and cells are accepted in its
  delivery window ``[b + 3, b')``. Takes, boundaries, cancelled and *off* frames are the
  receiver's (fabric link specification, "ucs_lnk_rx: fabric-link receiver", sections
  "Settings, frames and the acknowledgement level" and "Edge cases").
* ``c`` is the edge at which a cell's tag is on ``data_in``; the receiver shows the tag at
  ``c + 2``, header and payload byte ``k`` (``k`` = 0 .. 51, cell byte ``4 + k``) at
  ``c + 3 + k`` and the cell's result at ``c + 55``; a truncation beside the frame pulse
  ``b' + 2`` of the boundary that cut it; a stray byte on ``data_in`` at ``t`` at ``t + 2``.
* A *flow* is a (source, destination) pair. Link ``k`` tracks the sixteen flows
  (``s``, ``k``), ``s`` = 0 .. 15.

4. Frame numbering
==================

The checker numbers frames as the generator does (generator specification, "Frame
numbering"): frame ``n`` is the one that ``t0(n)`` starts, the first frame start after
reset begins frame 0, and every edge with ``frame_start = 1`` starts a new number (a frame
start held high for three edges uses three numbers). Both blocks count from their reset, which the integrator releases at the same
edge for both (assumption C1). Numbers are 32 bits and wrap from 0xFFFFFFFF to 0.

``FRAME_NUM`` is loaded at each frame start: ``FRAME_NUM(t0(n)) = n``; before the first
frame start after reset it reads 0xFFFFFFFF. ``FRAME_COUNT`` counts frame starts,
saturating, cleared by a write.

*Arrival frame.* Each take of link ``k`` records the frame number of the frame start whose
take it is: at the take ``b - 1 = t0(n) + R - 1`` that is ``n`` (the receiver's offset is at
least 2, so ``FRAME_NUM`` already holds ``n``; a frame start at the take edge itself does
not change it). A cell's *arrival frame* ``A`` is the number recorded by the take that
began the receiver frame in whose delivery window its tag arrived.

With the deployment defaults (``LAUNCH`` 1 and ``RX_OFFSET`` 3 for the 4x4 element,
``LAUNCH`` 6 and ``RX_OFFSET`` 11 for the fabric) a cell launched in frame ``n`` and
delivered there has its tag at ``b(n) + 3`` (fabric link specification, "Receiver frame and
acknowledgement hold"), so its arrival frame is ``n``. In general the arrival frame equals
the launch frame when ``RX_OFFSET <= LAUNCH + latency`` and the CRC byte falls before
``b'`` (latency 2 for the element, 5 for the fabric).

::

   edge           t0(n)  ...  b-1=t0+R-1  b    b+2  b+3   ...  b+56  ...  t0(n+1)  ...  b'-1    b'
   frame_start    1           0           0    0    0          0          1             0       0
   FRAME_NUM      n-1 -> n    n           n    n    n          n          n -> n+1      n+1     n+1
   take                       1 (records n)                                             1 (records n+1)
   rx frame pulse                              1                                                      (b'+2)
   data_in                                          T     ...  C
   arrival frame                                    n

5. The verifier
===============

5.1 What is checked
-------------------

For each cell the receiver of link ``k`` hands over, the verifier collects: the tag's source
``src`` and priority ``prio``; header bytes ``H0 .. H3`` (``k`` = 0 .. 3); the sequence
number ``S`` = ``{B4, B5}``; the frame number ``F`` = ``{B6, B7, B8, B9}``; the payload
bytes ``B10 .. B51``; the arrival frame ``A`` and the acknowledgement level of its frame;
the receiver's result. Bytes that never arrived (a truncated cell) read 0x00.

.. table:: Checks

   ============ ======================================================================================
   check        condition for an error
   ============ ======================================================================================
   truncation   the receiver reports ``lnk_rx_cell_trunc``: the frame ended before the CRC byte
   CRC          the receiver reports ``lnk_rx_cell_crc_err``: the link CRC over tag, header and
                payload does not match (a corrupted byte anywhere in bytes 3 .. 56 of the cell)
   header       any of: ``H0 != {4'h0, src}`` (GFC 0, VPI high nibble the tag's source);
                ``H1[3:0] != 0`` (VCI bits 15:12); ``H2 != 0x02``; ``H3 != {3'b000, prio, 4'b0000}``
                (VCI low nibble 0 + priority against the tag's priority, PT 0, CLP 0)
   misroute     ``H1[7:4] != k``: the cell's destination is not this link
   payload      a PRBS byte differs: ``B(10+i) != prbs_byte(x(i))`` for some ``i`` = 0 .. 41, with
                ``x(0) = {1'b1, H0[3:0], H1[7:4], S, F[5:0]}`` and ``x(i+1) = prbs_out(x(i))``
                (``ucs_lib_prbs31``): the seed of the generator's "Test cell" rebuilt from the
                cell's own fields, and each byte compared as it arrives
   sequence     against the flow's expected number ``E = E(src, k)``: ``d = (S - E) mod 2^16``
                is 0 in order; 1 .. 0x7FFF a gap of ``d`` lost cells; 0xFFFF a duplicate of the last
                accepted cell; 0x8000 .. 0xFFFE an old cell (reordered, or a duplicate of an older
                one)
   stray byte   the receiver reports ``lnk_rx_stray``: a non-zero byte outside a cell in an
                ``on`` frame (a second cell in a frame, bytes leaked from another frame, a tag
                before ``b + 3``)
   ============ ======================================================================================

The payload check covers bytes 4 .. 9 indirectly: the sequence number, the source, the
destination and frame bits 5:0 seed the PRBS, so a change of any of them that the CRC
missed changes the expected payload. Frame bits 31:6 are not covered (a wrong value shows
only as a wrong latency).

5.2 Verdict, in the order of judging
------------------------------------

Every cell gets exactly one verdict, the first row that applies. Stray bytes are not cells;
each one is counted on its own (section 5.6).

.. table:: Verdicts

   ===== ============== ========== ======================================== ==================================
   order verdict        class code condition                                flow ``E(src, k)`` afterwards
   ===== ============== ========== ======================================== ==================================
   1     ``TRUNC``      1          truncated                                unchanged
   2     ``CRC``        2          CRC error                                ``E + 1`` if the frame's level
                                                                            was positive, else unchanged
   3     ``HEADER``     3          header error                             as ``CRC``
   4     ``MISROUTE``   4          destination is not ``k``                 unchanged
   5     ``PAYLOAD``    5          payload error                            as ``CRC``
   6     ``NACK``       --         intact, frame's level negative           unchanged
   7     ``DUP``        7          ``d = 0xFFFF``                           unchanged
   8     ``OLD``        8          ``0x8000 <= d <= 0xFFFE``                unchanged
   9     ``GAP``        6          ``1 <= d <= 0x7FFF``: accepted           ``S + 1``
   10    ``GOOD``       0          ``d = 0``: accepted                      ``S + 1``
   ===== ============== ========== ======================================== ==================================

``src`` is always the tag's source. *Intact* means rows 1 to 5 do not apply. *Accepted*
cells (``GAP`` and ``GOOD``) are counted as received good and enter the latency statistics.
The error classes are ``TRUNC``, ``CRC``, ``HEADER``, ``MISROUTE``, ``PAYLOAD``, ``GAP``,
``DUP``, ``OLD`` and ``STRAY`` (code 9); ``NACK`` is not an error.

Why these rows:

* A truncation comes first: its CRC was never seen. A CRC error comes before every field
  check, because any field may be the corrupted one.
* A header error comes before the misroute check: if the fixed fields are wrong the
  destination field is not trusted either. A misroute comes before the payload check,
  which is seeded with the destination the cell names.
* *Received unacknowledged.* A cell that arrives in a frame whose level was negative is
  retried by the generator, which sees the same level (fabric link specification,
  "Acknowledgement"): the copy comes again. The ``NACK`` cell is counted, and is kept out of
  the sequence tracking and the latency, so that the retried copy is in order and not a
  duplicate. Its content is still checked: a corrupted cell is an error of the fabric
  whatever the level.
* *Damaged cells of a positive frame.* The generator took the positive level as a delivery
  and has moved on to the flow's next sequence number. A cell with a CRC, header or payload
  error in a positive frame is therefore counted as the flow's next cell: ``E`` advances by
  one, and the next cell of the flow is in order. A single corrupted byte is reported once,
  as ``CRC``, not also as a gap. A corruption of the tag's source field itself advances the
  wrong flow; that shows as a ``GAP`` on the real flow and a ``DUP`` or ``OLD`` on the named
  one.
* A truncation does not advance ``E``: a frame start that cuts a cell is seen by its
  transmitter too, which retries the cell (fabric link specification, "Cut frames"). A
  truncation that the transmitter did not see (a fabric fault) is also a gap when the next
  cell of the flow arrives.
* A misrouted cell belongs to another link's flow and does not touch this link's flows. In
  a positive frame its generator counts it delivered, so the link it was meant for reports
  a ``GAP`` of one when that flow's next cell arrives there.

5.3 What each fault looks like
------------------------------

.. table:: Faults and the counters they move (positive frames, one fault, flow traffic continuing)

   ======================================== =============================================
   fault                                    counters that move
   ======================================== =============================================
   a byte of bytes 3 .. 56 corrupted        ``CRC`` +1
   a cell dropped by the fabric             ``GAP`` +1 and ``LOST`` +1 at the flow's next
                                            cell (a run of ``n`` lost cells: ``LOST`` +n)
   a cell delivered twice                   ``DUP`` +1
   two cells of a flow swapped              ``GAP`` +1, ``LOST`` +1, then ``OLD`` +1
   a cell delivered to link ``j != k``      ``MISROUTE`` +1 on ``j``; ``GAP`` +1, ``LOST``
                                            +1 on ``k`` at the flow's next cell
   frame ended before the CRC byte          ``TRUNC`` +1 (retried: no gap)
   a non-zero byte outside a cell           ``STRAY`` +1 per byte
   a wrong header field, CRC intact         ``HEADER`` +1
   a wrong PRBS byte, CRC intact            ``PAYLOAD`` +1
   a cell in a negative frame               ``NACK`` +1 (the retried copy: ``GOOD`` +1)
   ======================================== =============================================

So each class is told apart by the counter it moves: a dropped cell moves ``GAP`` and
``LOST`` alone; a reordering leaves an ``OLD`` behind; a duplicate moves ``DUP`` alone.

5.4 Destinations and links
--------------------------

Link ``k`` is fabric output port ``k`` (element specification, "The 16x16 fabric": the
first nibble's route names back element ``k / 4``, the second its output ``k mod 4``). A
cell's destination is the header's VPI low nibble, ``H1[7:4]``; it is misrouted on link
``k`` when that is not ``k``, compared on all four bits. In the 4x4 element deployment link
``k`` is element output ``k`` (``NUM_LINKS`` = 4 is enough) and the routing byte carries
only ``dest[1:0]`` (fabric link specification, "Routing byte"): a generator that sends to a
destination of 4 or more has it delivered on output ``dest mod 4``, where it is counted as
misrouted.

5.5 Sequence tracking
---------------------

Link ``k`` keeps ``E(s, k)``, the next expected sequence number of flow (``s``, ``k``), for
each source ``s``. Reset sets every ``E`` to 0, the generator's first number; nothing else
does (``CTRL.CLEAR`` clears statistics, not flows). Arithmetic is modulo 2^16, as the
generator's numbers wrap. A gap is counted in ``GAP`` (cells after a gap) and ``LOST``
(cells missing, the sum of the gaps).

5.6 Stray bytes
---------------

Each ``lnk_rx_stray`` pulse is one stray byte: ``STRAY`` +1, ``STATUS.STRAY``, the link's
error bit, and a first-error record with class 9 whose header, sequence, source and level
fields are 0 and whose frame is ``FRAME_NUM`` at the stray pulse, ``FRAME_NUM(t + 2)`` for a byte
on ``data_in`` at ``t`` (section 8.4). The receiver does not hand over the byte itself.

6. Latency
==========

6.1 Definition
--------------

The latency of an accepted cell is ``A - F`` modulo 2^32: its arrival frame (section 4)
minus the frame number in its payload, the frame of its first launch. With the deployment
defaults a cell delivered at its first launch has latency 0 and each retry adds one: the
latency counts the frames the cell spent being retried, by lost arbitration or a negative
acknowledgement. Only accepted cells (``GOOD`` and ``GAP``) are measured; their frame field
has passed the CRC. A frame field from the future (``F > A``) gives a large value near
2^32 (misuse).

Per link the statistics are ``LAT_COUNT`` (cells measured), ``LAT_MIN`` and ``LAT_MAX``
(32 bits; with no cell, 0xFFFFFFFF and 0) and ``LAT_SUM`` (64 bits, two registers). A cell
updates all four together; once ``LAT_COUNT`` has reached 0xFFFFFFFF none of them changes,
so the sum never overflows (it is below ``(2^32 - 1)^2``) and ``LAT_SUM / LAT_COUNT`` is
always the mean of the cells counted. The five registers are cleared together, by a write
to any of them or ``CTRL.CLEAR``.

6.2 The round-robin bound
-------------------------

Assume the deployment defaults (so latency counts retries), frames of at least 57 cycles
with no cut, acknowledgement ``ALWAYS`` on the destination links, equal priority, and
transmitters that retry in the very next frame (fabric link specification, "Throughput").

*One element output.* Each output keeps a pointer to its last winner and grants the first
requester in the order ``last + 1, last + 2, last + 3, last``; the pointer moves to the
winner at every committed decision (element specification, "Arbitration"). Let input ``i``
request output ``o`` in every frame until it wins, and let ``m`` inputs in all (``i``
included) request ``o`` in those frames. When ``i`` loses, the winner ``w`` lies before
``i`` in the order, and the pointer moves to ``w``; at the next decision (``i`` requests at
every one of them) only an input strictly between ``w`` and ``i`` can beat ``i``. The
distance from the pointer to ``i`` shrinks at every loss, so ``i`` loses at most ``m - 1``
decisions in a row, at most 3. This is the element's bound (at most 3 frames of waiting).

*The 16x16 fabric.* A cell from input port ``4f + j`` to destination ``q`` first requests
front element ``f``'s output towards back element ``b = q / 4``, then back ``b``'s output
``q mod 4``; the front's decision commits whatever the back decides. A cell that loses at
either is retried in the next frame.

.. table:: Latency bound of ``m`` contending equal-priority flows, every flow offering a cell in every frame

   ================== ================================================ =====================
   contention         condition                                        ``LAT_MAX`` of a flow
   ================== ================================================ =====================
   none               the flow is alone at its front output and at     0
                      its back output
   at the front only  the ``m`` flows come from one front ``f`` and    ``<= m - 1``
                      go to back ``b``; no flow from another front
                      goes to their destinations
   at the back only   the ``m`` flows go to one destination ``q``      ``<= m - 1``
                      from ``m`` different fronts, each the only flow
                      of its front towards back ``q / 4``
   at both            --                                               no bound
   ================== ================================================ =====================

With contention at one element only, the other element grants the flow whenever it is
offered, so the bound of one element output applies: ``m - 1 <= 3``. At full load the
winners rotate strictly and every cell after each flow's first has a latency of exactly
``m - 1`` (the first cells wait between 0 and ``m - 1`` frames, by the pointers' reset
values). With contention at both elements there is no bound: the front's rotation and the
back's can stay out of phase for ever. Example: inputs 0 and 1 (front 0) and 4 and 5
(front 1), all to destination 0: front 0 alternates 0, 1, 0, 1, front 1 alternates 4, 5,
4, 5, and back 0 alternates front 0, front 1; so the back grants input 0 in every even frame
and input 5 in every odd one, and inputs 1 and 4 never deliver. In the 4x4 element
deployment the first row and the one-output bound apply: ``m <= 4`` flows to one output,
``LAT_MAX <= m - 1``.

A high-priority cell never loses to a low-priority one (element specification,
"Arbitration"); the fabric carries the cell's priority in both nibbles. A single
high-priority flow whose front output and back output have no other high-priority
requester has latency 0 whatever the low-priority load.

A negative acknowledgement adds one frame per negative level the cell meets: under
``K`` of ``M`` a cell that arrives in a negative frame is retried in the next frame, so an
uncontended flow's latency is at most the longest run of negative frames, ``M - K``.

7. Acknowledgement patterns
===========================

Each link drives its receiver's ``ack_next`` from its own pattern; the receiver takes it at
each take and holds it as ``ack_from_output`` for the receiver frame (fabric link
specification, "Acknowledgement"). The pattern advances once per take: the value taken at
the ``j``-th take after the pattern was (re)started is ``a(j)``, ``j`` = 0, 1, 2, ....
Frames without a take (cancelled by an early frame start, or off) do not advance it.

.. table:: Modes (``ACK_CFG.MODE``)

   ====== ============ ==================================================================
   code   mode         ``a(j)``
   ====== ============ ==================================================================
   0      ``NEVER``    0
   1      ``ALWAYS``   1 (the reset mode)
   2      ``KM``       1 if ``p(j) < K``, with ``p(j) = j mod M'``, ``M' = max(M, 1)``:
                       positive in the first ``K`` of every ``M`` frames (``K >= M``:
                       always; ``K = 0``: never)
   3      ``RANDOM``   1 if ``r(j) < P``: positive with probability ``P / 256``
   ====== ============ ==================================================================

*LFSR of the random mode.* The PRBS-31 step of the library, ``ucs_lib_prbs31``
(``x^31 + x^28 + 1``, eight shifts a step, library specification, "ucs_lib_prbs31: PRBS-31
byte step"): ``x(0) = SEED`` (31 bits), ``x(j+1) = prbs_out(x(j))``, and
``r(j) = prbs_byte(x(j))``, the eight new bits of step ``j``. Examples, ``P`` = 0x80:

::

   SEED          r(0) .. r(7)                    a(0) .. a(7)
   0x01234567    10 72 DC BF 27 C8 72 8C         1 1 0 0 1 0 1 0      (the reset seed)
   0x5A404085    10 84 89 5B 29 41 ..            1 0 0 1 1 1          (the generator's worked seed)

A zero seed keeps the register at zero: ``r(j) = 0`` for every ``j`` (positive in every
frame for ``P > 0``).

*Restart.* Reset and every write to the link's ``ACK_CFG`` or ``ACK_SEED`` that completes
at edge ``w`` (also one that writes the old value) restart the pattern: ``p = 0`` and
``x = SEED``, with the new settings. The first take at an edge ``t > w`` takes ``a(0)`` of
the new pattern; a take at ``w`` itself still takes the old pattern's value. So software
that changes a pattern while frames run knows exactly from which take the new one counts.

Example, ``KM`` with ``K = 2``, ``M = 3``: ``a`` = 1 1 0 1 1 0 ...; ``ack_from_output``
changes at the boundaries that follow the takes.

8. Register map
===============

8.1 Access timing
-----------------

The APB3 slave answers every transfer with exactly two wait states: a transfer whose setup
edge is ``s`` (``psel(s) = 1``, ``penable(s) = 0``) has ``pready(s+1) = pready(s+2) = 0``
and ``pready(s+3) = 1`` and completes at ``w = s + 3``; ``pslverr(w)`` is its response.
``pready`` is 0 at every other edge; ``prdata`` and ``pslverr`` carry meaning only at a
completion edge. The read multiplexer over 300 words is split into two registered stages,
one per wait state.

* A write completing at edge ``w`` takes effect at edge ``w``. A write answered with
  ``PSLVERR`` has no effect.
* A read completing at edge ``w`` returns the registers' contents in cycle ``w - 3``,
  ``Q(w-3)``. Reads have no side effects.
* ``irq(t) = |(STATUS(t-2) & IRQ_EN(t-2))``.
* When a write and a hardware update hit one register at the same edge, the write applies
  first and the update then applies to the written value: a counter cleared at the edge of
  an increment holds 1; a status bit written 1 at the edge it is set stays 1; the latency
  statistics cleared at the edge of a cell's commit hold that cell alone.

8.2 Map
-------

All registers are 32 bits. ``RW`` read-write; ``RO`` read only (a write is an error);
``W1C`` write 1 to clear; ``WC`` any write clears; ``CMD`` write 1 acts once, reads 0.
Reserved bits read 0 and ignore writes. ``PSLVERR`` is 1, with no effect and ``PRDATA`` 0,
for an unmapped address (every address not listed, ``paddr[1:0] != 0``, the unused words of
a link block, links ``k >= NUM_LINKS``) and for a write to an ``RO`` register.

.. table:: Global registers

   ======== ================= ===== ==========================================================
   address  name              acc.  content
   ======== ================= ===== ==========================================================
   0x000    ``ID``            RO    0x1C05_0100: block code 0x1C05, version 1.0
   0x004    ``CTRL``          CMD   bit 0 ``CLEAR``: clears every counter, the latency
                                    statistics, ``FRAME_COUNT``, ``ERR_LINKS`` and the
                                    first-error record at the write's edge; not ``STATUS``,
                                    the flows, the patterns or ``FRAME_NUM``. Reads 0
   0x008    ``STATUS``        W1C   sticky events (section 8.3), reset 0
   0x00C    ``IRQ_EN``        RW    interrupt enable, same bits as ``STATUS``, reset 0
   0x010    ``RX_OFFSET``     RW    7:0 the receivers' ``RX_OFFSET`` (2 .. 56), reset 11 (the
                                    fabric default; 3 for the 4x4 element)
   0x014    ``FRAME_NUM``     RO    number of the current frame (section 4), reset 0xFFFFFFFF
   0x018    ``FRAME_COUNT``   WC    frame starts, saturating
   0x01C    ``ERR_LINKS``     W1C   bit ``k``: link ``k`` committed an error (any class)
   0x020    ``FE_INFO``       WC    first error: 31 ``VALID``; 23:20 tag source; 16 the
                                    frame's level was negative (0 for a stray byte); 11:8
                                    link; 3:0 class code. Any write clears the whole record
   0x024    ``FE_HEADER``     RO    first error: ``H0 .. H3`` in bits 31:24 .. 7:0 (0 for bytes
                                    not received; 0 for a stray byte)
   0x028    ``FE_SEQ``        RO    first error: 31:16 the flow's expected ``E``, 15:0 the
                                    received ``S`` (0 for a stray byte)
   0x02C    ``FE_FRAME``      RO    first error: the arrival frame; for a stray byte
                                    ``FRAME_NUM`` at its stray pulse (section 5.6)
   ======== ================= ===== ==========================================================

.. table:: Link ``k`` block at 0x800 + 0x80 ``k``

   ======== ================= ===== ==========================================================
   offset   name              acc.  content
   ======== ================= ===== ==========================================================
   0x00     ``GOOD``          WC    cells accepted (verdicts ``GOOD`` and ``GAP``)
   0x04     ``NACK``          WC    cells received unacknowledged (verdict ``NACK``)
   0x08     ``TRUNC``         WC    verdicts ``TRUNC``
   0x0C     ``CRC``           WC    verdicts ``CRC``
   0x10     ``HEADER``        WC    verdicts ``HEADER``
   0x14     ``MISROUTE``      WC    verdicts ``MISROUTE``
   0x18     ``PAYLOAD``       WC    verdicts ``PAYLOAD``
   0x1C     ``GAP``           WC    verdicts ``GAP`` (accepted cells that followed a gap)
   0x20     ``LOST``          WC    cells missing: the sum of ``d`` over the ``GAP`` verdicts
   0x24     ``DUP``           WC    verdicts ``DUP``
   0x28     ``OLD``           WC    verdicts ``OLD``
   0x2C     ``STRAY``         WC    stray bytes
   0x30     ``LAT_COUNT``     WC    cells measured; a write to any ``LAT_*`` clears all five
   0x34     ``LAT_MIN``       WC    smallest latency, reset and clear 0xFFFFFFFF
   0x38     ``LAT_MAX``       WC    largest latency, reset and clear 0
   0x3C     ``LAT_SUM_LO``    WC    latency sum, bits 31:0
   0x40     ``LAT_SUM_HI``    WC    latency sum, bits 63:32
   0x44     ``ACK_CFG``       RW    1:0 ``MODE`` (reset 1, ``ALWAYS``); 15:8 ``K`` (reset 1);
                                    23:16 ``M`` (reset 2); 31:24 ``P`` (reset 0x80). A write
                                    restarts the pattern (section 7)
   0x48     ``ACK_SEED``      RW    30:0 ``SEED`` (reset 0x01234567). A write restarts the
                                    pattern
   ======== ================= ===== ==========================================================

Every counter is 32 bits, saturating at 0xFFFFFFFF, reset to 0 and cleared by a write or
``CTRL.CLEAR``; ``LOST`` saturates too (``min(LOST + d, 0xFFFFFFFF)``). The two halves of
``LAT_SUM`` are updated at the same edge; software that reads them while cells arrive reads
``HI``, ``LO``, ``HI`` and repeats when the two ``HI`` values differ.

8.3 Status and interrupt
------------------------

.. table:: ``STATUS`` (0x008) and ``IRQ_EN`` (0x00C)

   ===== ============== ============================================================== ==============
   bit   name           set when                                                       edge
   ===== ============== ============================================================== ==============
   0     ``TRUNC``      a ``TRUNC`` verdict on any link                                commit
   1     ``CRC``        a ``CRC`` verdict                                              commit
   2     ``HEADER``     a ``HEADER`` verdict                                           commit
   3     ``MISROUTE``   a ``MISROUTE`` verdict                                         commit
   4     ``PAYLOAD``    a ``PAYLOAD`` verdict                                          commit
   5     ``GAP``        a ``GAP`` verdict                                              commit
   6     ``DUP``        a ``DUP`` verdict                                              commit
   7     ``OLD``        an ``OLD`` verdict                                             commit
   8     ``STRAY``      a stray byte                                                   commit
   9     ``NACK``       a ``NACK`` verdict (information, not an error)                 commit
   10    ``CFG_ERR``    a receiver reports ``RX_OFFSET`` invalid (``lnk_rx_cfg_err``)  ``w + 3``
   ===== ============== ============================================================== ==============

Bit ``c - 1`` is the class of code ``c``. ``CFG_ERR`` is set at every edge at which a
receiver's ``lnk_rx_cfg_err`` is high: from ``w + 3`` after a write of an invalid value at
``w`` (the receiver's two-edge settings pipeline after the register), for as long as the
value stays invalid; a write 1 to clear while it is still invalid is overridden at once.

8.4 First error record
----------------------

The record holds the first error committed after reset or after its last clear (a write to
``FE_INFO`` or ``CTRL.CLEAR``): ``VALID`` is set and the fields are loaded at the error's
commit edge, and nothing changes until the next clear. When errors of several links commit
at the same edge the lowest link is recorded; when a cell verdict and a stray byte of one
link commit at the same edge, the cell. A clear at the edge of an error's commit records
that error.

9. Counters and commit timing
=============================

Every update that a cell causes, on every register, is made at one edge, its *commit*:

.. table:: Commit edges

   ======================================= ====================================================
   event                                   commit edge
   ======================================= ====================================================
   cell, tag on ``data_in`` at ``c``, CRC  ``c + 56``: one edge after the receiver's result
   byte received (any verdict but TRUNC)   (``c + 55``)
   truncated cell                          ``b' + 3``: one edge after the truncation pulse
                                           (``b' + 2``)
   stray byte on ``data_in`` at ``t``      ``t + 3``: one edge after the stray pulse
   frame start at ``t0``                   ``t0``: ``FRAME_NUM``, ``FRAME_COUNT``
   ======================================= ====================================================

At a cell's commit: its verdict's counter (``GOOD`` and ``GAP`` both for a ``GAP``;
``LOST`` by ``d``), the latency statistics of an accepted cell, the flow ``E(src, k)``,
the ``STATUS`` bit of its class, the link's ``ERR_LINKS`` bit and the first-error record
for an error. A read completing at ``w`` shows the commits at edges up to ``w - 3``.
A receiver frame holds at most one cell, so a link's next cell appears at the receiver at
least two edges after the previous cell's commit (in frames of 57 edges or more, one cell
per frame). A stray byte can commit at the edge of a truncation's commit (a non-zero byte
at the boundary) but never at the edge of a complete cell's (that edge belongs to the CRC
byte).

10. Misuse
==========

.. table:: Response to misuse

   ======================================== ==========================================================
   misuse                                   response
   ======================================== ==========================================================
   ``RX_OFFSET`` outside 2 .. 56            ``CFG_ERR``; frames started with it are off: no take, level
                                            0, nothing received, patterns do not advance
   ``RX_OFFSET`` changed while frames run   the receivers latch it at the next frame start; the
                                            receiver frame that spans the change is longer or shorter
                                            (fabric link specification, "Edge cases")
   ``M = 0`` in ``KM``                      as ``M = 1``: every frame positive if ``K > 0``
   ``SEED = 0``                             ``r(j) = 0``: every frame positive for ``P > 0``, never for
                                            ``P = 0``
   generator reset alone, or the checker    frame numbers and sequence numbers no longer agree: gaps,
   reset alone                              old cells, wrong latencies; reset both together
   frame field later than the arrival       latency ``A - F`` wraps to a large value
   unmapped address, ``RO`` write,          ``PSLVERR``, no effect, ``PRDATA`` 0
   unaligned address
   counters at 0xFFFFFFFF                   they stay there until cleared
   ======================================== ==========================================================

11. Reset
=========

``rst_n`` is asserted asynchronously and released synchronously by the integrator, at the
same edge as the generator's. Low, it clears all control state asynchronously: outputs 0,
every register at its reset value, every flow's ``E`` at 0, ``FRAME_NUM`` 0xFFFFFFFF, every
pattern restarted, the receivers without a frame, no cell or commit in flight. A cell in
progress when ``rst_n`` falls is never committed. After reset the receivers accept nothing
before their first boundary (fabric link specification, "Edge cases"), the acknowledgement
levels are 0 until the first take, and the first frame start begins frame 0. The clear
takes effect as soon as ``rst_n`` falls, also between edges. Pure data registers (the
captured bytes of a cell, the read pipeline's data) are not reset; nothing reads them before
they are written.

12. Microarchitecture
=====================

.. table:: Units

   ===================== ===========================================================================
   unit                  function
   ===================== ===========================================================================
   ``ucs_tck_regs``      APB3 slave (input flops, two wait states), global registers, ``FRAME_NUM``
                         and ``FRAME_COUNT`` (``frame_start`` into a flop that selects between
                         prepared values, so that no adder follows the pin), status and irq,
                         write strobes to the links, read multiplexer stage 2
   ``ucs_tck_ferr``      first-error record: a priority tree over the links' commit details
   ``ucs_tck_link``      one link: the units below, wiring only
   ``ucs_lnk_rx``        fabric-link receiver (fabric link specification)
   ``ucs_tck_ack``       ``ACK_CFG``, ``ACK_SEED``, pattern state (phase, LFSR through
                         ``ucs_lib_prbs31``), ``ack_next``
   ``ucs_tck_vfy``       frame info per take and frame pulse, cell capture, header, misroute and
                         PRBS checks (``ucs_lib_prbs31``), verdict register and commit details
   ``ucs_tck_seq``       the sixteen expected sequence numbers of the link, read at the tag,
                         difference and class, write at the commit
   ``ucs_tck_lat``       latency ``A - F``, compares and the 64-bit sum, prepared while the
                         payload arrives, and the five statistics registers
   ``ucs_tck_cnt``       the twelve counters of the link and read multiplexer stage 1 over the
                         link's nineteen words
   ===================== ===========================================================================

.. table:: Pipeline of one cell on a link (edges from the tag's appearance at the receiver, ``e = c + 2``)

   ============== =========================================================================
   edge           what is registered
   ============== =========================================================================
   ``e``          tag source and priority; the arrival frame and level from the frame info;
                  ``E(src)`` read from the flow store; captured bytes cleared
   ``e+1..e+4``   header bytes; header and misroute flags accumulate
   ``e+5, e+6``   sequence number bytes
   ``e+7``        ``d = S - E`` (16-bit subtract)
   ``e+8``        sequence class (in order, gap, duplicate, old); ``S + 1``, ``E + 1``
   ``e+7..e+10``  frame number bytes; at ``e+10`` the PRBS seed from the fields
   ``e+11``       latency ``A - F`` (32-bit subtract)
   ``e+12``       ``latency < LAT_MIN``, ``latency > LAT_MAX``; low half of the sum
   ``e+13``       high half of the sum with the carry
   ``e+11..e+52`` payload bytes compared with the regenerated PRBS bytes, one a cycle
   ``e+53``       the receiver's result is seen: verdict register (one-hot) and details
   ``e+54``       commit: counters, statistics, flow, status, first-error record
   ============== =========================================================================

Each stage holds at most one 32-bit add or compare. The latency statistics prepared at
``e+12`` and ``e+13`` are used at the commit unless a clear of the statistics came in
between (or at the commit edge), in which case the commit starts them afresh from the cell;
the result is that of section 8.1. A truncated cell's result can come as early as ``e+1``
(a tag at ``b' - 1``), its commit at ``e+2``; it uses none of the prepared values. The next
cell of a link starts at the earliest two edges after the commit, so the stages never
overlap. The read multiplexer: stage 1 selects the word of each link (19 words), stage 2 the
link or the global word.

13. Checks
==========

``ucs_tchk`` is a lint and elaboration top of ``tests/cases/tchk.configs`` (``make
lint.verilator.top.ucs_tchk lint.slang.top.ucs_tchk elab.top.ucs_tchk``): Verilator
``-Wall``, slang and Yosys with no latch, loop, undriven or multiply driven net. Its timing
target, 500 MHz on ASAP7 at the slow corner, is checked by ``make synth-tchk`` (synthesis
and floorplan, no wire parasitics), which printed at sixteen links: worst setup slack +603 ps
(WC) and +786 ps (BC), worst hold slack +67 ps and +31 ps, 136,870 cells of which 23,324
flops. The block has not been placed and routed.

Bound checkers (simulation only; ``rtl/checkers/ucs_tchk_bind.sv``, listed with the
library and link checkers in ``rtl/checkers/tchk_checkers.f``):

.. table:: Checkers

   ===================== ======================================================================
   checker               asserts
   ===================== ======================================================================
   ``ucs_tck_vfy_chk``   one result per cell start and none without one; a complete cell's
                         result 53 edges after its start, a truncation's beside a frame pulse;
                         one one-hot verdict one edge after each result and none otherwise;
                         the flow read and the sequence class against the checker's own
                         shadow of the flow store
   ``ucs_tck_cnt_chk``   each counter changes only at a commit of its class or a clear, the
                         clear first, by one (``LOST`` by ``d``), and saturates; the increment
                         conditions follow the committed verdict
   ``ucs_tck_lat_chk``   no values without a cell; ``LAT_MIN <= LAT_MAX`` while ``LAT_COUNT >
                         0``; every commit equals the checker's own update of the previous
                         values with the cell's ``A - F``, a clear first
   ``ucs_tck_ack_chk``   ``ack_next`` equals the checker's own pattern (phase counter and a
                         bit-serial PRBS-31), restarted at the writes
   ``ucs_apb_chk``       the APB3 protocol on the slave port
   ===================== ======================================================================

The receiver's checker and the checkers of the two library cells the block uses
(``ucs_lib_crc8`` inside the receiver, ``ucs_lib_prbs31``) are bound as well, through their
own bind files. After a reset pulse between edges the checks that look back pause: for two
edges, the APB checker's (which look one edge back) for one.

The block bench, its reference model and its tests are written from this document alone,
independently of the RTL. The bring-up system bench (generator, fabric,
checker and frame start generator) checks zero errors at every load, the latency bound of
section 6.2 and an independent injector for each error class.

Counter saturation, the frozen latency statistics and the frame number and flows across
their wrap, out of reach by counting, are checked by depositing the counters, ``FRAME_NUM``
and the flow store just below their limits (``make test-tchk``: the ``saturate`` and
``wrap`` tests, and a deliberate test bug on a copy of the RTL with ``FRAME_COUNT``
wrapping, which the ``saturate`` test catches; it is not run under ``wrap``).
``ucs_tck_vfy_chk`` keeps its own shadow of the flow store, which a deposit cannot reach, so
it is paused for the ``wrap`` runs; the model and the bench's injector judge check every
cell there.

14. Assumptions
===============

.. table:: Choices this specification makes

   ==== ================================================================ ==============================================
   id   choice                                                           reason
   ==== ================================================================ ==============================================
   C1   the generator and the checker are reset together and count       the frame number and the sequence numbers are
        every frame start from 0                                         shared state that neither block transmits
                                                                         separately
   C2   a cell's arrival frame is the number recorded at the take of     the take is where the level of the frame is
        its receiver frame                                               decided, so a cell's frame and its level come
                                                                         from one record
   C3   one verdict per cell, in the order of section 5.2                counters that add up to the cells received,
                                                                         and a fault reported once
   C4   a damaged cell of a positive frame advances its flow             the generator counted it delivered; a
                                                                         corrupted byte is then one ``CRC`` error, not
                                                                         also a gap
   C5   a truncated or misrouted cell does not advance a flow            a cut cell is retried; a misrouted cell is of
                                                                         another link's flow
   C6   ``NACK`` cells skip sequence tracking and latency                the generator retries them: the copy that
                                                                         counts comes later
   C7   ``DUP`` is ``S = E - 1``; every other cell behind ``E`` is       a retry that the transmitter missed repeats
        ``OLD``                                                          the last cell; anything older is reordering
   C8   the pattern advances per take, restarted by any write of its     frames without a take carry no level; a write
        registers                                                        gives software an exact starting point
   C9   the random mode uses ``ucs_lib_prbs31`` with a byte compare,     one stated LFSR for generator and checker;
        ``P / 256``                                                      eight fresh bits a frame
   C10  misroute compared on all four destination bits, also in the      a destination of 4 or more in the 4x4
        4x4 element deployment                                           element deployment is a generator setting
                                                                         error
   C11  two wait states on every APB transfer                            the read multiplexer over 300 words in two
                                                                         registered stages at 500 MHz
   ==== ================================================================ ==============================================
