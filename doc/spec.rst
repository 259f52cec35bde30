===============================================
ucalegon-switch: switching element and fabric
===============================================

:Scope: ``ucs_element`` (the 4x4 switching element in its original, front and back
        variants), ``ucs_fabric_board`` and ``ucs_fabric16`` (the 16x16 fabric).
:Reference: P. Curzon, the Fairisle switching element verification case study, sections
            "The Fairisle switch", "The 4 by 4 fabric" and "Variations on the design".

.. contents::
   :local:
   :depth: 1

1. Overview
===========

The element is a 4x4 cell switch for a slotted (framed) ATM network. Four input port
controllers inject one cell each per frame, byte-wide and synchronous to one clock. The
first byte of a cell is its routing byte. The element arbitrates each output on its own
from the routing bytes, switches the winning cells' bytes to the outputs (zero bytes where
no cell is granted), and returns to every input an acknowledgement: negative until the
decision, then the requested output port controller's acknowledgement for a winner and
negative for everyone else until the frame ends.

The 16x16 fabric is eight elements in two rows on two identical boards: four front
elements read the first nibble of the routing byte and forward the routing byte, four back
elements read the second nibble and strip it.

There is no register bus. All behaviour is fixed by four parameters.

.. table:: Parameters of ``ucs_element``

   ================= ========= ========= ==================================================
   parameter         values    default   meaning
   ================= ========= ========= ==================================================
   ``FS_DELAY``      0 .. 15   0         frame start delay in clock cycles
   ``NIBBLE_SEL``    0, 1      0         0: decode byte bits 3:0, 1: decode byte bits 7:4
   ``STRIP_ROUTE``   0, 1      1         1: strip the routing byte; 0: forward it, one more
                                         cycle of data latency
   ``ROUTE_SWAP_EN`` 0, 1      0         1: build the route-swap logic; 0: the
                                         ``route_swap`` pin is unused
   ================= ========= ========= ==================================================

.. table:: Named variants

   ======================= ========== ============ ============= ===============
   variant                 FS_DELAY   NIBBLE_SEL   STRIP_ROUTE   ROUTE_SWAP_EN
   ======================= ========== ============ ============= ===============
   original (4x4 fabric)   0          0            1             0
   front (16x16 fabric)    5          0            0             1
   back (16x16 fabric)     8          1            1             0
   ======================= ========== ============ ============= ===============

Every combination of parameter values is legal and behaves by the tables of section 3.
The reference verified several intermediate combinations; the three named variants are
the ones the fabric uses.

2. Pins
=======

Verilog-2005 has no array ports, so every group of links is one flat bus: link ``k`` of a
byte bus occupies bits ``8k+7 : 8k``, link ``k`` of a one-bit bus is bit ``k``.

Every data output and every acknowledgement output is driven straight from a flop, and
every input goes straight into a flop (``frame_start`` through the delay line, which is a
wire at ``FS_DELAY = 0``, into the frame timing unit's input flop). All ports can therefore
carry external input and output delays.

.. table:: ``ucs_element`` pins

   ===================== ===== ======= ============= ==========================================
   pin                   dir   width   reset value   meaning
   ===================== ===== ======= ============= ==========================================
   ``clk``               in    1       --            the single clock, rising edge
   ``rst_n``             in    1       --            asynchronous assert, active low; released
                                                     synchronously to ``clk`` by the integrator
   ``frame_start``       in    1       --            frame start, active high, level sensitive
   ``data_in``           in    32      --            four input links, byte ``k`` = input ``k``
   ``route_swap``        in    1       --            route swap (front element); unused when
                                                     ``ROUTE_SWAP_EN = 0``
   ``ack_from_output``   in    4       --            acknowledgement from output port
                                                     controller ``o`` (1 = positive)
   ``data_out``          out   32      0x00000000    four output links, byte ``o`` = output ``o``
   ``ack_to_input``      out   4       0             acknowledgement to input port controller
                                                     ``i`` (1 = positive)
   ===================== ===== ======= ============= ==========================================

.. table:: ``ucs_fabric_board`` pins (board ``h`` of the fabric; local front ``f'``, local back ``b'``)

   ===================== ===== ======= ============= ==========================================
   pin                   dir   width   reset value   meaning
   ===================== ===== ======= ============= ==========================================
   ``clk``, ``rst_n``,   in    1 each  --            to all four elements
   ``frame_start``
   ``route_swap_strap``  in    1       --            to both front elements' ``route_swap``
   ``data_in``           in    64      --            board input ``4f'+k`` = front ``f'`` input ``k``
   ``ack_to_input``      out   8       0             ack to board input ``4f'+k``
   ``data_out``          out   64      0             board output ``4b'+o`` = back ``b'`` output ``o``
   ``ack_from_output``   in    8       --            ack from board output ``4b'+o``
   ``conn_data_out``     out   32      0             connector link ``c = 2f'+b'``: front ``f'``
                                                     output ``2+b'``
   ``conn_ack_in``       in    4       --            connector link ``c = 2f'+b'``: ack for front
                                                     ``f'`` output ``2+b'``
   ``conn_data_in``      in    32      --            connector link ``c = 2j+b'``: back ``b'``
                                                     input ``2+j``
   ``conn_ack_out``      out   4       0             connector link ``c = 2j+b'``: back ``b'``
                                                     ``ack_to_input[2+j]``
   ===================== ===== ======= ============= ==========================================

.. table:: ``ucs_fabric16`` pins

   ===================== ===== ======= ============= ==========================================
   pin                   dir   width   reset value   meaning
   ===================== ===== ======= ============= ==========================================
   ``clk``, ``rst_n``,   in    1 each  --            to all eight elements
   ``frame_start``
   ``data_in``           in    128     --            fabric input port ``p`` = bits ``8p+7:8p``
   ``ack_to_input``      out   16      0             ack to fabric input port ``p``
   ``data_out``          out   128     0             fabric output port ``q``
   ``ack_from_output``   in    16      --            ack from fabric output port ``q``
   ===================== ===== ======= ============= ==========================================

3. Frame timing
===============

Conventions
-----------

* Every pin is sampled at rising edges of ``clk``; ``x(t)`` is the value of pin ``x`` at
  edge ``t``, inputs and outputs alike. A path through ``n`` flops has latency ``n``.
* Intervals are half open: ``[a, b)`` is ``a <= t < b``.
* The delayed frame start is ``fs_d(t) = frame_start(t - FS_DELAY)``, provided ``rst_n``
  was high at every edge in ``[t - FS_DELAY, t]``; reset clears the delay line.
* ``ts``: an edge with ``fs_d(ts) = 1``. Frame start is level sensitive: every high
  cycle starts a frame. ``te`` is the next such edge, which is also the next frame's ``ts``.
* ``ta``: the first edge with ``ts < ta < te`` at which bit 0 (the active bit) of any
  ``data_in`` byte is high. The byte at ``ts`` itself belongs to the ending frame, so an
  active bit at ``ts`` is not a routing byte. A frame with a ``ta`` is *active*, one
  without is *inactive*.
* ``w(o)``: the winner of output ``o`` in the frame's decision (section 5), or none.

Pin behaviour
-------------

.. table:: Output pins over a frame, for every output ``o`` and input ``i``

   =========================== =================================== ===================================
   interval                    ``STRIP_ROUTE = 1``                 ``STRIP_ROUTE = 0``
   =========================== =================================== ===================================
   data, inactive frame        0x00 over ``[ts+3, te+3)``          0x00 over ``[ts+4, te+4)``
   data, active, before window 0x00 over ``[ts+3, ta+5)``          0x00 over ``[ts+4, ta+3)``
   data, active, window        ``data_in[w(o)](t-2)`` over         ``data_in[w(o)](t-3)`` over
                               ``[ta+5, te+3)``; 0x00 if no winner ``[ta+3, te+4)``; 0x00 if no winner
   ack, inactive frame         0 over ``[ts+3, te+3)``             same
   ack, active, before window  0 over ``[ts+3, ta+5)``             same
   ack, active, window         ``ack_from_output[o](t-2)`` over    same
                               ``[ta+5, te+3)`` if ``i`` won
                               ``o``; 0 for losers and inputs
                               that made no request
   =========================== =================================== ===================================

The ``STRIP_ROUTE = 1`` column is the reference's interval form (its STABLE and DURING
specification of the element's data output). The routing byte at ``ta`` and the two bytes
after it never reach an output: the element needs them to decide. With ``STRIP_ROUTE = 0``
one more cycle of data latency opens the window at ``ta+3``, so the first byte out is the
routing byte itself and an output carries ``data_in(ta)`` to ``data_in(te)``. The
acknowledgement timing does not depend on ``STRIP_ROUTE``.

A frame whose ``te`` is ``ta+1`` or ``ta+2`` is cut inside the *decision window*: its
decision does not commit (section 5). The table still holds for it: the strip data window
and the ack window are empty, and the forward data window carries the routing byte and
the bytes up to ``te``.

Timing diagrams
---------------

Edges are numbered from ``ts``; ``R`` is the routing byte, ``Dn`` the cell byte ``n``
cycles after it, ``E`` a byte of the ending frame, ``.`` 0x00, ``fs`` is ``fs_d``.

Inactive frame, ``STRIP_ROUTE = 1`` (forward: every row one edge later)::

   edge        ts  +1  +2  +3  +4  ...  te  te+1 te+2 te+3
   fs          1   0   0   0   0   ...  1
   data_in     x   .   .   .   .   ...  x
   data_out    E   E   E   .   .   ...  .   .    .    (next frame)
   ack_to_in   E   E   E   0   0   ...  0   0    0    (next frame)

Active frame, ``STRIP_ROUTE = 1``, output ``o`` won by input ``w``, ``ta = ts+2``::

   edge        ts  +1  ta  +1  +2  +3  +4  +5  +6  ...  te   te+1 te+2 te+3
   data_in[w]  x   .   R   D1  D2  D3  D4  D5  D6  ...  Dn   x
   data_out[o] E   E   E   .   .   .   .   D3  D4  ...  Dn-2 Dn-1 Dn   (next)
                                           ^ ta+5            last: te+2

Active frame, ``STRIP_ROUTE = 0``, same inputs::

   edge        ts  +1  ta  +1  +2  +3  +4  +5  +6  ...  te   te+1 te+2 te+3 te+4
   data_in[w]  x   .   R   D1  D2  D3  D4  D5  D6  ...  Dn   x
   data_out[o] E   E   E   E   .   R   D1  D2  D3  ...  Dn-3 Dn-2 Dn-1 Dn   (next)
                               ^ts+4 ^ ta+3                            last: te+3

Acknowledgements of the same frame, both variants, with ``ta = ts+1``; ``Ak`` is
``ack_from_output[o](ta+k)``, ``Zk`` is ``ack_from_output[o](te-k)``::

   edge             ts  ta  +1  +2  +3  +4  +5     ...  te      te+1    te+2    te+3
   ack_from_out[o]  x   x   x   x   A3  A4  A5     ...  Z0      x
   ack_to_input[w]  E   E   E   0   0   0   A3     ...  Z2      Z1      Z0      (next)
   ack_to_input[l]  E   E   E   0   0   0   0      ...  0       0       0       (loser)

4. Routing byte
===============

.. table:: Routing byte layout (assumption A1)

   =========== ========================= ==========================
   byte bit    ``NIBBLE_SEL = 0``        ``NIBBLE_SEL = 1``
   =========== ========================= ==========================
   0           active (both)             active (both)
   1           priority (1 = high)       --
   3:2         route (requested output)  --
   4           --                        unused
   5           --                        priority (1 = high)
   7:6         --                        route (requested output)
   =========== ========================= ==========================

The reference fixes only the active bit and that one bit of the routing byte is priority;
the nibble layout is this specification's assumption (A1). In the selected nibble, bit 1
is priority and bits 3:2 are the route field.

*Request.* Input ``i`` requests output ``route(i)`` iff its active bit is high at ``ta``.
An input whose active bit rises after ``ta`` in the same frame makes no request.

*Swap.* ``route(i) = nibble[3:2] XOR 2'b10`` when ``ROUTE_SWAP_EN = 1`` and
``route_swap(ta) = 1``; otherwise ``route(i) = nibble[3:2]``. The swap pin is sampled at
``ta`` with the routing bytes (it goes through its own input flop beside the data input
register). Requests for outputs 0 and 1 go to 2 and 3, and the reverse.

5. Arbitration
==============

Each output ``o`` is arbitrated on its own from the requests at ``ta``.

1. *Priority filter.* If any requester of ``o`` is high priority, only the high-priority
   requesters are eligible; otherwise all requesters are.
2. *Round robin.* Output ``o`` keeps ``last(o)``, its last winner. The winner is the first
   eligible input in the order ``last+1, last+2, last+3, last`` (mod 4). Reset value:
   ``last(o) = 3``, so input 0 goes first.
3. *One pointer per output,* shared by both priority classes.
4. *Commit.* The decision commits, and ``last(o)`` moves to the winner of ``o`` (for every
   ``o`` that has one), unless a delayed frame start arrives at ``ta+1`` or ``ta+2``.
   A frame cut in this decision window leaves every pointer unchanged; the ack window of
   such a frame is empty, so all its acknowledgements are 0.

Four equal-priority inputs that request one output in every frame therefore win in strict
rotation: over 4,000 frames, 1,000 each, and none waits more than 3 frames. A high-priority
request never loses to a low-priority one.

The three-frame bound holds among requesters of one class only while the other class wins
nothing in between, because a winner of either class moves the one pointer. Example: inputs
1 and 2 request an output at low priority in every frame and input 0 at high priority in
every second frame. Input 0 wins each frame it requests, so the pointer stands at 0 in every
low-only frame and input 1 wins all of them: input 2 never wins. With the classes exchanged
(input 0 low in every frame, inputs 1 and 2 high in every second frame) input 2's
high-priority requests never win.

6. Bad input
============

No case below can hang the element, and none can put one frame's bytes or grants into the
next, whatever happened in the frame: from ``te+3`` (``te+4`` when ``STRIP_ROUTE = 0``) no
data output carries a byte of the frame, and it is 0x00 until the next frame's data window
opens; every ack is 0 from ``te+3`` until the next frame's ack window opens.

.. table:: Response to bad input

   ============================== ================================================ ==========================
   input                          response                                         normal again
   ============================== ================================================ ==========================
   frame start at ``ta+1`` or     the decision does not commit, pointers           at the new frame, whose
   ``ta+2`` (decision window)     unchanged, acks 0; strip: nothing delivered;     ``ts`` is that frame start
                                  forward: routing byte and bytes to ``te``
                                  forwarded by the table
   frame start held high for      a new (inactive) frame at every high edge:       from the last high edge,
   ``n`` cycles                   data 0x00 and acks 0 from 3 edges (4 forward)    which is the ``ts`` of a
                                  after the first high edge                        normal frame
   active bits rising on          ``ta`` is the first; only inputs active at       same frame
   different inputs in            ``ta`` request; a late input gets acks 0 and
   different cycles               its bytes go nowhere
   active bits before the first   ignored: the element is idle until the first     first ``ts`` after reset
   frame start after reset        delayed frame start
   active bit high at ``ts``      not a routing byte (it belongs to the ending     same frame
                                  frame)
   very long frame                no limit: counters saturate                      --
   ============================== ================================================ ==========================

7. Reset and power-up
=====================

* ``rst_n`` low clears all control state asynchronously: ``data_out`` 0x00, ``ack_to_input``
  0, the frame start delay line 0, the frame FSM idle, all grants empty, every ``last(o)``
  at 3. If ``rst_n(t) = 0`` then every output at edge ``t`` is at its reset value and the
  state after edge ``t`` is the reset state. Data registers that do not decide anything
  (the data input and forward registers) are not reset.
* The clear is asynchronous: every output takes its reset value as soon as ``rst_n``
  falls, also between edges. A pulse that falls and rises between edges ``t-1`` and ``t``
  leaves the element in the reset state for edge ``t``, which then samples its inputs as
  the first edge after reset does (a frame start at ``t`` enters the delay line); a frame
  start already in the delay line is cleared.
* After reset the element is idle, with every output at its reset value until the first
  frame's table of section 3 applies (from that frame's ``ts+3``, ``ts+4`` for the forward
  data outputs); it ignores active bits and starts its first frame at the first delayed
  frame start. A frame start on the first edge after reset is a normal frame start
  (``ts`` = that edge when ``FS_DELAY = 0``).
* Recovery without reset. From arbitrary register contents and ``rst_n`` never asserted,
  let ``ts`` be the first delayed frame start produced by an external frame start (that is,
  ``FS_DELAY`` edges after the first edge at which ``frame_start`` is high). From ``ts+3``
  on, every pin meets the tables of sections 3 and 5; the forward data outputs, whose
  table starts at ``ts+4``, meet it from ``ts+4``. This holds because every piece of
  control state except the round-robin pointers is overwritten by a frame start, and every
  pointer value is legal: only the order of the rotation depends on the power-up state.
  (The reference found that the element resets itself on the first real frame start; this
  specification makes that a requirement.)

8. The 16x16 fabric
===================

::

           board 0 (route_swap_strap = 0)              board 1 (route_swap_strap = 1)
      in 0-3 -> front 0 --o0,o1--> back 0 -> out 0-3   in 8-11  -> front 2 --o0,o1--> back 2 -> out 8-11
      in 4-7 -> front 1 --o0,o1--> back 1 -> out 4-7   in 12-15 -> front 3 --o0,o1--> back 3 -> out 12-15
                  |  o2,o3                 ^ i2,i3                 |  o2,o3                ^ i2,i3
                  +------- connector ------|-----------------------+                       |
                                           +--------------- connector ---------------------+

* Fabric input port ``4f+k`` is front element ``f`` input ``k``; fabric output port
  ``4b+o`` is back element ``b`` output ``o``.
* Board ``h`` holds fronts ``2h`` and ``2h+1`` and backs ``2h`` and ``2h+1``. Front ``f'``
  output ``b'`` (``b' < 2``) goes to on-board back ``b'`` input ``f'``; front ``f'`` output
  ``2+b'`` leaves through connector link ``2f'+b'`` and arrives at the other board's back
  ``b'`` input ``2+f'``. Acknowledgements run the same links backwards.
* Front elements: ``FS_DELAY = 5``, ``NIBBLE_SEL = 0``, ``STRIP_ROUTE = 0``,
  ``ROUTE_SWAP_EN = 1``. Back elements: ``FS_DELAY = 8``, ``NIBBLE_SEL = 1``,
  ``STRIP_ROUTE = 1``, ``ROUTE_SWAP_EN = 0``. One ``frame_start`` feeds all eight.
* The first nibble's route field names the global back element ``b``, the second nibble's
  the output ``o`` of that back element: the cell leaves on fabric output ``4b+o``. Each
  nibble has its own priority bit (bits 1 and 5).
* Board 1's fronts have ``route_swap`` tied high: its on-board backs are global 2 and 3,
  which the swap maps to front outputs 0 and 1. So on both boards the route field means
  the global back index.

End-to-end offsets. Take ``ts`` and ``ta`` at the front element (``ts`` = external frame
start + 5). The front forwards ``data_in(ta)..data_in(te)`` over ``[ta+3, te+4)`` with
latency 3. The back's frame start is ``ts+3`` (8 - 5 = 3, exactly the front's latency), so
the back sees the forwarded routing byte at ``ta+3``, its own ``ta``, and the last cell
byte at ``te+3``, its own ``te``. The back strips: its window is ``[ta+3+5, te+3+3)`` with
latency 2. End to end, a granted cell's bytes ``data_in(ta+3)`` to ``data_in(te)`` appear
on its fabric output over ``[ta+8, te+6)``, 5 cycles after they entered, and fabric outputs
are 0x00 at every other edge of a frame.

The acknowledgements compose the same way. The front's ack window is ``[ta+5, te+3)``
and it passes the back's ``ack_to_input`` two cycles late; the back's window is
``[ta+8, te+6)`` and it passes the output port's ack two cycles late. A fabric input whose
cell won at the front and at the back therefore sees ``ack_from_output[q](t-4)`` over
``[ta+10, te+3)`` (empty when ``te < ta+8``). Earlier in the front's window the input
sees what the back passed two cycles before: 0 over ``[max(ta+5, ts+8), ta+10)``, and,
when ``ta < ts+3``, over ``[ta+5, ts+8)`` the tail of the back's ack window of the
*previous* frame on that link. This follows from the element table applied per element;
an input port controller of the fabric takes its acknowledgement from ``[ta+10, te+3)``.

Fronts with different first active edges. Each front element has its own ``ta_f``
(section 3) and forwards its routing byte even when its own decision is cut. Back ``b``'s
``ta`` is the earliest forwarded routing byte that reaches it, ``min(ta_f) + 3`` over the
fronts with a cell for ``b``; a front whose routing byte arrives later is a late input at
that back (section 6): it makes no request, its cell goes nowhere and its input sees a
negative acknowledgement. Over ``[ta_f+10, te+3)`` an input sees
``ack_from_output[q](t-4)`` if its cell was delivered on output ``q``, and 0 if it lost at
its front, at its back or as a late input. This is why all sixteen inputs of a fabric
inject on the same edge (section 12).

With a back delay of 5 (the reference's faulty
back element) the back's frame is three cycles early against its data and the cell tail is
cut off: the fabric test shows this on a copy of the design.

9. Microarchitecture
====================

::

                 +----------------------------- ucs_element ---------------------------------+
  frame_start -->| ucs_fs_delay --> ucs_timing --(decide, commit, data_en, ack_en)-----+        |
                 |                       ^ active bits                                |        |
  data_in x4 --->| ucs_dataswitch: in reg -+-> [fwd reg] -> AND-OR mux -> out reg ---+-------->| data_out x4
  route_swap --->|          swap reg       |                 ^ grant 16                        |
                 |                         +--> ucs_decode --> 4x ucs_arbiter --+               |
  ack_from_out ->| ucs_ack: in reg -> per-input select of won output -> gate -> out reg ------->| ack_to_input x4
                 +------------------------------------------------------------------------------+

Cycle ``c`` below is the clock period that follows edge ``c``: a register "in cycle ``c``"
holds what it loaded at edge ``c``; combinational logic in cycle ``c`` is sampled by the
registers at edge ``c+1``, and a register loaded at edge ``c+1`` is visible on a pin at
edge ``c+2``.

.. table:: Pipeline of an active frame (register contents per cycle)

   ======= ==================== =================================== ==================================
   cycle   input registers      control                             data path
   ======= ==================== =================================== ==================================
   ts      fs_s1 = 1            FSM -> wait for active              --
   ta      byte_s1 = R          decide: decode, filter, round robin --
                                into the grant registers
   ta+1    byte_s1 = D1         grant valid, FSM decided            forward: data_en = 1, mux takes
                                                                    fwd reg = R (pin at ta+3)
   ta+2    byte_s1 = D2         commit strobe if fs_s1 was 0 in     --
                                ta+1 and ta+2
   ta+3    byte_s1 = D3         pointers moved; ack_en = 1; strip:  strip: mux takes byte_s1 = D3
                                data_en = 1                         (pin at ta+5); ack mux likewise
   te      fs_s1 = 1            FSM -> wait; strip data_en and      last strip byte Dn (pin te+2)
                                ack_en stay 1 this cycle
   te+1    --                   strip data_en = ack_en = 0;         forward: last byte Dn (pin te+3)
                                forward data_en still 1
   te+2    --                   forward data_en = 0                 --
   ======= ==================== =================================== ==================================

Window enables, as registers in cycle ``c``:

* ``tim_data_en_q``: ``c`` in ``[ta+3, te+1)`` when ``STRIP_ROUTE = 1``, in
  ``[ta+1, te+2)`` when ``STRIP_ROUTE = 0``.
* ``tim_ack_en_q``: ``c`` in ``[ta+3, te+1)`` for both.
* ``tim_decide_s1`` (combinational) is high in cycle ``ta``; ``tim_commit_s1``
  (combinational) is high in cycle ``ta+2`` of a frame not cut in the decision window.

A grant lives from its decision until the next decision overwrites it; the earliest next
decision is in cycle ``te+1``, after every window of the old frame has closed (the forward
data window's last cycle is ``te+1``, and the new grant is visible from ``te+2``). The
window enables alone make a grant visible, so no grant can act in the next frame.

The deepest logic path is stage-1 byte -> decode -> priority filter -> round robin ->
grant register, about ten gate levels, well inside a 2 ns cycle on ASAP7 at the slow
corner. No stage may be merged.

Units and their ports
---------------------

A port carries the name of the signal it connects, prefixed by the unit that drives it.
Suffixes: ``_s1`` a stage-1 signal (one flop from the pins, or logic fed only by stage-1
flops), ``_s2`` a stage-2 pipeline register or logic fed by one, ``_q`` a state register, ``_d`` a register's
next value, ``_dly`` the delayed frame start. Grant matrices are 16 bits, bit ``4o+i``
meaning "input ``i`` holds output ``o``".

.. table:: Unit ports

   ==================== ==================================== ===== ===== ===========================================
   unit                 port                                 dir   width meaning
   ==================== ==================================== ===== ===== ===========================================
   ``ucs_fs_delay``     ``clk``, ``rst_n``, ``frame_start``  in    1     pins
   #(FS_DELAY)          ``fsd_frame_start_dly``              out   1     ``frame_start`` after FS_DELAY flops (reset
                                                                         0); a wire when FS_DELAY = 0
   ``ucs_timing``       ``clk``, ``rst_n``                   in    1
   #(STRIP_ROUTE)       ``fsd_frame_start_dly``              in    1     into the input flop ``tim_frame_start_s1``
                        ``dsw_active_s1``                    in    4     bit 0 of each stage-1 byte
                        ``tim_decide_s1``                    out   1     cycle ``ta``: load the grant registers
                        ``tim_commit_s1``                    out   1     cycle ``ta+2``, uncut frames: move pointers
                        ``tim_data_en_q``                    out   1     data window enable (register)
                        ``tim_ack_en_q``                     out   1     ack window enable (register)
   ``ucs_decode``       ``dsw_byte_s1``                      in    32    stage-1 bytes
   #(NIBBLE_SEL,        ``dsw_route_swap_s1``                in    1     stage-1 swap bit (0 when ROUTE_SWAP_EN = 0)
   ROUTE_SWAP_EN)       ``dec_req_s1``                       out   16    bit ``4o+i``: input ``i`` active and
                                                                         requesting ``o``
                        ``dec_high_s1``                      out   4     bit ``i``: input ``i`` active, high priority
   ``ucs_arbiter``      ``clk``, ``rst_n``                   in    1
   (one per output)     ``dec_req_s1``                       in    4     requests for this output, bit ``i``
                        ``dec_high_s1``                      in    4     high priority of input ``i``
                        ``tim_decide_s1``, ``tim_commit_s1`` in    1
                        ``arb_grant_q``                      out   4     one-hot winner, 0 when none; held
                        ``arb_grant_valid_q``                out   1     ``arb_grant_q != 0``, registered
   ``ucs_dataswitch``   ``clk``, ``rst_n``                   in    1
   #(STRIP_ROUTE,       ``data_in``                          in    32    pins, into ``dsw_byte_s1``
   ROUTE_SWAP_EN)       ``route_swap``                       in    1     pin, into ``dsw_route_swap_s1``
                        ``arb_grant_q``                      in    16    grant matrix
                        ``tim_data_en_q``                    in    1
                        ``dsw_byte_s1``                      out   32    stage-1 bytes
                        ``dsw_active_s1``                    out   4     bit 0 of each stage-1 byte
                        ``dsw_route_swap_s1``                out   1     stage-1 swap bit
                        ``data_out``                         out   32    output register (reset 0)
   ``ucs_ack``          ``clk``, ``rst_n``                   in    1
                        ``ack_from_output``                  in    4     pins, into ``ack_from_output_s1``
                        ``arb_grant_q``                      in    16    grant matrix
                        ``tim_ack_en_q``                     in    1
                        ``ack_to_input``                     out   4     output register (reset 0)
   ``ucs_element``      the pins of section 2                            wiring only
   ==================== ==================================== ===== ===== ===========================================

Internal names that the bound checkers and the formal harness read: ``ucs_timing``:
``tim_state_q`` (``UCS_TIM_IDLE``, ``UCS_TIM_WAIT``, ``UCS_TIM_DECIDED``),
``tim_frame_start_s1``, ``tim_since_ta_q`` (cycles since ``ta``, saturating);
``ucs_arbiter``: ``arb_last_q`` (2 bits, the last winner); ``ucs_ack``:
``ack_from_output_s1``. Shared constants are localparams in ``rtl/include/ucs_defs.vh``,
included inside each module body; constants of one unit are localparams of that unit. Port
widths are written as numbers, because an ANSI port list cannot see localparams of the
module body.

10. Verification plan
=====================

.. table:: What is checked, and by which make target

   ====================================================== ======================== ================
   check                                                  how                      target
   ====================================================== ======================== ================
   every pin equals the reference model on every cycle,   scoreboard, mismatch     ``make test``
   all variants, zero mismatches                          count printed, must be 0
   4 equal-priority inputs on one output, 4,000 frames:   counted in the bench     ``make test``
   1,000 wins each, longest wait <= 3 frames
   high priority never loses to low priority              counted over the random  ``make test``
                                                          runs, must be 0
   end-to-end cell delivery through the fabric over       independent cell checker ``make test``
   ``[ta+8, te+6)``, nothing else delivered
   the same checker fails on a copy with back FS_DELAY 5  expected-fail test       ``make test``
   interval properties, one winner, priority, round       SymbiYosys, prove mode,  ``make formal``
   robin bound, decision window, recovery                 FS_DELAY 0, 5, 8 and
                                                          FS_DELAY 0 + forward
   swap logic vanishes when tied off                      eqy                      ``make formal``
   bound SVA twins of the properties                      Verilator ``--assert``   ``make test``
   90% of RTL lines, branches and toggle bits (both       Verilator coverage data  ``make coverage``
   directions), every cover point hit
   30 one-line RTL faults each caught, or proved          faults on copies, eqy    ``make mutants``
   equivalent (at most two waived)
   no latch, loop, undriven or multiply driven net        Yosys read_slang         ``make elab``
   Verilator -Wall, slang, Verible format                 lint                     ``make lint``
   500 MHz on ASAP7, slow and fast corners                OpenROAD flow            ``make pnr``
   ====================================================== ======================== ================

Element configurations: the three named variants; FS_DELAY 0 with STRIP_ROUTE 0; FS_DELAY 0
with NIBBLE_SEL 1; ROUTE_SWAP_EN 1 at FS_DELAY 0 with the swap pin toggling between frames.

Directed cases, each on every configuration where it applies: frame start on the first
edge after reset; frames with no active input; four inputs on one output with mixed
priorities; all sixteen route/input pairs; every output contested at once; swap on and
off for every route; frames of 1 to 5 cycles after ``ta``; frame start at ``ta+1`` and
``ta+2``; frame start held high; active bits rising in different cycles; active bits before
the first frame start; reset mid-frame and inside the decision window; random initial state
then reset; random initial state without reset, checked from the recovery point.

Random streams on named fixed seeds: random frame lengths (including 1 to 3 cycles after
``ta``), routing bytes, priorities, output acknowledgements, and injected bad input; and
unconstrained pin stimulus (frame starts, resets, active bits, swap and acks at random
edges, including resets while a frame start is in the delay line). Every
run has a cycle budget; a run that exceeds it fails (the fabric bench also fails a run that
completes no frame for 2,000 edges).

Fabric cases: one cell end to end through every front/back path; both boards; contention at
the front and at the back; full random load.

Cover points (counted by the benches): each output won by each input; high beats low;
decision window cut at ``ta+1`` and at ``ta+2``; frame start held high; late active bit;
frame of 1 cycle after ``ta``; reset inside a frame; swap high with each route.

11. Assumptions
===============

.. table:: Assumptions this specification makes where the reference is silent

   ==== ================================================================ ======================================================
   id   assumption                                                       reason
   ==== ================================================================ ======================================================
   A1   routing nibble: bit 1 priority, bits 3:2 route; byte bit 0       the reference fixes only the active bit and that one
        active                                                           bit is priority
   A2   forward variant: one extra data flop, window ``[ta+3, te+4)``,   the reference says the extra delay lets outputs be
        first byte out is the routing byte                               enabled "in time" for the routing byte; with the
                                                                         strip figures that cannot be literal, and this is the
                                                                         choice that makes the fabric's offsets consistent
   A3   ack latency 2 (input flop, output flop), window                  the reference gives the ack behaviour, not its timing
        ``[ta+5, te+3)``
   A4   round-robin order ``last+1 .. last``, reset ``last = 3``, one    the reference arbitrates in two stages: priority
        pointer per output shared by both priority classes               first, then round robin among the remaining cells;
                                                                         one pointer per output meets the 1,000-each target
   A5   decision commits unless ``te`` is ``ta+1`` or ``ta+2``           the decision needs the two cycles after ``ta``; a
                                                                         frame cut there has no visible grant
   A6   frame start is level sensitive, active bit at ``ts`` belongs to  the reference delimits frames by consecutive high
        the ending frame                                                 frame-start times and starts the output intervals at
                                                                         ``ts+3``
   A7   swap bit sampled at ``ta`` with the routing bytes                it is part of the routing decision
   A8   ``rst_n`` asserted asynchronously, released synchronously        no synchronizer inside the block
   A9   fabric connector numbering ``c = 2f'+b'``                        the reference shows the two-board split, not pin
                                                                         numbers
   ==== ================================================================ ======================================================

12. Integration
===============

What a board or chip that uses the element or the fabric has to provide. The figures are
the ones this specification and the block's timing constraints assume.

.. table:: Integration requirements

   ========================= ===============================================================
   item                      requirement
   ========================= ===============================================================
   reset                     ``rst_n`` may fall at any time, also between clock edges: the
                             outputs take their reset values at once. Its release must be
                             synchronous to ``clk`` (a reset synchronizer outside the block:
                             asynchronous assert, release through two flops on ``clk``). The
                             release is timed as a data input (recovery and removal) from
                             placement on. All eight elements of a fabric share one reset.
   input timing              every input pin goes straight into a flop. The constraints give
                             the neighbour half a cycle (1,000 ps at 500 MHz) for its
                             clock-to-output and the link, and assume that no input changes
                             earlier than 100 ps after the clock edge at the pin (the minimum
                             input delay). A neighbour on the same clock with outputs straight
                             from flops meets this when its clock arrives no earlier than ours;
                             a neighbour whose clock leads by more than its clock-to-output
                             less 100 ps needs a delay on the link.
   output timing             every output comes straight from a flop; the receiver has half a
                             cycle for the link and its setup time.
   frame start               one ``frame_start`` wire to all eight elements of a fabric,
                             sampled at the same edge; the elements delay it themselves.
   frame length              a frame delivers ``data_in(ta+3) .. data_in(te)``, that is
                             ``te - ta - 2`` bytes. With the routing byte at the earliest
                             position, ``ta = ts+1``, a cell of ``n`` delivered bytes needs a
                             frame of at least ``n + 3`` cycles. A 53-byte cell needs 56; the
                             fabric-link cell of the companion blocks (routing byte, two pads,
                             54 delivered bytes) needs ``te - ta >= 56``, 57 cycles.
   injection                 every input of an element, and all sixteen inputs of a fabric,
                             put their routing bytes on the same edge. An input whose active
                             bit rises later than the first in its frame makes no request
                             (section 6). In the fabric a front element whose ``ta`` is later
                             than another's turns its cells into late inputs at the backs.
   acknowledgement window    a port controller samples the acknowledgement inside
                             ``[ta+5, te+3)`` for a single element and inside
                             ``[ta+10, te+3)`` for the fabric (section 8); earlier cycles of
                             the fabric's window can still show the previous frame's level.
   ========================= ===============================================================
