=======================================================
ucalegon-switch: library cells of the companion blocks
=======================================================

:Scope: ``ucs_lib_sync`` (two-flop synchronizer), ``ucs_lib_async_fifo`` (asynchronous
        FIFO), ``ucs_lib_crc8`` (CRC-8 step of the ATM HEC and the fabric link CRC) and
        ``ucs_lib_ram_sp`` (one-port RAM wrapper), with their bound checkers.
:Reference: ITU-T Recommendation I.432, B-ISDN user-network interface: physical layer
            specification, section "Header error control" (HEC generation and the coset).

.. contents::
   :local:
   :depth: 1

1. Overview
===========

The companion blocks (port controllers, frame start generator, traffic generator and
checker, trace unit) share five cells. Two of them are the only way a signal may cross
from one clock domain to another: a block either synchronizes a single bit or a Gray code
through ``ucs_lib_sync``, or passes words through ``ucs_lib_async_fifo``. No other signal
crosses. Every RAM sits behind ``ucs_lib_ram_sp``, and every CRC-8 in the project, the HEC
and the fabric link CRC alike, is built from ``ucs_lib_crc8``; the traffic generator's and
checker's payload sequence from ``ucs_lib_prbs31``.

.. table:: The cells

   ======================== ============ ====================================================
   cell                     clocks       does
   ======================== ============ ====================================================
   ``ucs_lib_sync``         destination  ``STAGES`` flops in series on each bit, reset to 0
   ``ucs_lib_async_fifo``   write, read  words from one clock to another: flop storage,
                                         Gray pointers through ``ucs_lib_sync``, full and
                                         empty each computed and registered in its own domain
   ``ucs_lib_crc8``         none         one byte of CRC-8 (x^8 + x^2 + x + 1), MSB first,
                                         combinational
   ``ucs_lib_ram_sp``       one          one-port RAM, read latency 1, no write mask: the
                                         shape of the ASAP7 fakeram macros
   ``ucs_lib_prbs31``       none         eight bits of PRBS-31 (x^31 + x^28 + 1),
                                         combinational
   ======================== ============ ====================================================

Named constants shared by the users of these cells (the CRC polynomial, the HEC coset and
the HEC initial value, the PRBS-31 taps) are in ``rtl/include/ucs_lib_defs.vh``.

Conventions
-----------

As in the element's specification: every signal is sampled at rising clock edges, ``x(t)``
is the value of ``x`` sampled at edge ``t`` of the clock of ``x``'s domain, and a path
through ``n`` flops has latency ``n``. A flop that loads at edge ``t`` is seen with its new
value at edge ``t+1``. Intervals are half open.

Two clocks have no common edge numbering. Where a timing diagram relates them, the first
edge of the other clock *after* an event is called ``R1`` (read clock) or ``W1`` (write
clock), and later edges of that clock ``R2``, ``R3``, ... In an ideal, zero-delay
simulation ``R1`` is the first read edge strictly later than the write edge; an edge of
the other clock that coincides with the event does not see it. In silicon a change that
falls inside the capturing flop's setup and hold window may be seen one edge later (the
flop goes metastable and resolves either way), so every crossing latency below is exact in
an ideal simulation and may be one destination edge longer in silicon.

Reset
-----

Every reset is active low, asserted asynchronously and released synchronously to its own
clock by the integrator (there is no reset synchronizer inside any cell). All control
state is reset; pure data storage (FIFO words, the FIFO's output word, RAM contents and
RAM read data) is not.

2. ``ucs_lib_sync``: synchronizer
=================================

``STAGES`` flops in series on every bit, clocked by the destination clock and reset by the
destination domain's reset. The first flop of each bit is the only one whose input comes
from another clock domain.

.. table:: Parameters

   ============ ======== ========= ===================================================
   parameter    values   default   meaning
   ============ ======== ========= ===================================================
   ``WIDTH``    >= 1     1         bits synchronized side by side
   ``STAGES``   >= 2     2         flops per bit; 3 buys resolution time where the
                                   mean time between failures calls for it
   ============ ======== ========= ===================================================

.. table:: Ports

   ============= ===== =========== ============= =============================================
   port          dir   width       reset value   meaning
   ============= ===== =========== ============= =============================================
   ``clk``       in    1           --            destination clock
   ``rst_n``     in    1           --            destination reset, active low
   ``sync_in``   in    ``WIDTH``   --            asynchronous input, straight from a flop of
                                                 the source domain
   ``sync_out``  out   ``WIDTH``   0             synchronized output, straight from the last
                                                 stage
   ============= ===== =========== ============= =============================================

Behaviour: ``sync_out(t) = sync_in(t - STAGES)`` when ``rst_n`` was high at every edge
from ``t - STAGES`` to ``t``; 0 otherwise. A change of the input
between two destination edges is therefore first seen by logic after the synchronizer at
the ``STAGES + 1``-th destination edge after the change (``R1 + STAGES``, ``R1`` the
first edge after the change), one edge later in silicon if ``R1`` fell in the first
flop's window.

Rules of use (the bound checker enforces the first):

* A multi-bit input is a Gray code: it changes in at most one bit at a time. Any value the
  destination captures is then either the old or the new code, never a mixture. A
  destination slower than the source may see several steps at once; each captured value is
  still a valid code.
* The input comes straight from a flop of the source domain. Combinational logic in front
  of the synchronizer can glitch, and a glitch can be captured.
* A single-bit input must hold each level for at least one destination period plus the
  flop's setup and hold time to be seen; a shorter pulse may be lost. Pulses and events are
  crossed as toggles or through the FIFO.
* One source signal is synchronized in one place. Two synchronizers of the same signal can
  disagree for a cycle.

With ``WIDTH = 1``, ``sync_in`` tied high and ``rst_n`` the raw reset, the cell is a reset
synchronizer: its output falls with the raw reset, asynchronously, and rises at the
``STAGES``-th clock edge after the raw reset rises, synchronously.

Layout and timing constraints are in section 4.

3. ``ucs_lib_async_fifo``: asynchronous FIFO
============================================

Words written in the write clock domain are read, in order, in the read clock domain.
Storage is a register array of ``DEPTH`` words written by the write clock. Each side keeps
a binary pointer and its Gray code (``gray = ptr ^ (ptr >> 1)``) in flops, one bit wider
than the storage address, so that a full FIFO and an empty one differ. Each Gray pointer
crosses to the other side through a ``ucs_lib_sync`` of ``SYNC_STAGES`` stages; full is
computed and registered on the write side, empty on the read side, each from its own
pointer and the other side's synchronized, therefore older, pointer. A stale pointer only
ever makes a side more cautious: the writer may see full after the reader has made room,
the reader may see empty after a word has been written, never the reverse.

The read side is first-word fall-through with a registered output: while ``rd_empty`` is
low, ``rd_data`` already holds the oldest word, and ``rd_en`` takes it.

.. table:: Parameters

   ================= =================== ========= =============================================
   parameter         values              default   meaning
   ================= =================== ========= =============================================
   ``WIDTH``         >= 1                9         bits per word (the port controllers: a byte
                                                   and its start-of-cell flag)
   ``DEPTH``         power of two, >= 2  8         words of storage; the FIFO holds exactly
                                                   ``DEPTH`` words (the output register is not
                                                   extra room)
   ``SYNC_STAGES``   >= 2                2         stages of both pointer synchronizers
   ================= =================== ========= =============================================

Derived: ``ADDR_W = log2(DEPTH)``, pointer width ``PTR_W = ADDR_W + 1``. An illegal
``DEPTH`` or ``SYNC_STAGES`` stops elaboration (the cell instantiates a module that does
not exist, named after the rule it breaks).

.. table:: Ports

   ============= ===== =========== ============= ==============================================
   port          dir   width       reset value   meaning
   ============= ===== =========== ============= ==============================================
   ``wr_clk``    in    1           --            write clock
   ``wr_rst_n``  in    1           --            write domain reset, active low
   ``wr_en``     in    1           --            write ``wr_data`` at this edge; ignored while
                                                 ``wr_full`` is high
   ``wr_data``   in    ``WIDTH``   --            word to write
   ``wr_full``   out   1           0             no room: a write now would be dropped
   ``rd_clk``    in    1           --            read clock
   ``rd_rst_n``  in    1           --            read domain reset, active low
   ``rd_en``     in    1           --            take the word on ``rd_data`` at this edge;
                                                 ignored while ``rd_empty`` is high
   ``rd_data``   out   ``WIDTH``   not reset     oldest word, valid while ``rd_empty`` is low
   ``rd_empty``  out   1           1             no word to read
   ============= ===== =========== ============= ==============================================

All three outputs come straight from flops of their own domain. ``wr_en`` and ``rd_en`` may
be driven combinationally from ``wr_full`` and ``rd_empty`` (``rd_en = want & ~rd_empty``):
they enter only the last one or two levels of logic in front of their flops. The user
qualifies them with the flags; the cell also ignores a write while full and a read while
empty, so that no input sequence corrupts its state, but the bound checker flags both.

Behaviour at each edge
----------------------

This is the cycle model; ``x`` is the value sampled at the edge, ``x'`` the value after it.
``wr_ptr`` and ``rd_ptr`` count modulo ``2 * DEPTH``; ``rd_gray_sync`` is the read
pointer's Gray code at the write side's synchronizer output, ``wr_gray_sync`` the write
pointer's at the read side's; ``gray(p) = p ^ (p >> 1)`` and ``bin`` is its inverse.

Write clock edge, ``wr_rst_n`` high::

   wr_write      = wr_en and not wr_full
   if wr_write:    mem[wr_ptr mod DEPTH] = wr_data
   wr_ptr'       = wr_ptr + wr_write
   wr_gray'      = gray(wr_ptr')
   wr_full'      = (wr_ptr' - bin(rd_gray_sync)) mod (2 * DEPTH) == DEPTH

Read clock edge, ``rd_rst_n`` high::

   rd_read       = rd_en and not rd_empty
   rd_ptr'       = rd_ptr + rd_read
   rd_gray'      = gray(rd_ptr')
   avail         = gray(rd_ptr') != wr_gray_sync
   rd_empty'     = not avail
   if avail and (rd_read or rd_empty):
                   rd_data' = mem[rd_ptr' mod DEPTH]

The synchronizers delay by ``S = SYNC_STAGES`` edges of their destination clock:
``wr_gray_sync(t) = wr_gray(t - S)`` with ``wr_gray`` sampled at read edges, and
``rd_gray_sync(t) = rd_gray(t - S)`` with ``rd_gray`` sampled at write edges (0 while the
destination side's reset was low at any edge from ``t - S`` to ``t``).

The full test is done on Gray codes: ``wr_gray' == rd_gray_sync`` with its two most
significant bits inverted, which is the same condition, since adding ``DEPTH`` to a pointer
inverts exactly those two bits of its Gray code. The storage word at ``rd_ptr'`` is loaded
only when the read side already knows it was written, so ``rd_data`` never samples a word
the writer is changing.

Consequences a model and a proof can rely on:

* The FIFO holds ``wr_ptr - rd_ptr`` words (modulo ``2 * DEPTH``), never more than
  ``DEPTH``, and the reader never passes the writer, whatever the inputs do: a write while
  full and a read while empty are ignored (the checker flags them as user errors).
* ``wr_full`` rises only at an edge with a write, ``rd_empty`` only at an edge with a read.
  A write that fills the FIFO (as the writer sees it) raises ``wr_full`` at its own edge;
  a read of the last word the reader knows of raises ``rd_empty`` at its own edge.
* ``wr_full`` low means there is room; ``rd_empty`` low means a word is there: the flags
  are conservative, never optimistic.
* While ``rd_empty`` is low, ``rd_data`` changes only at an edge with a read. Words come
  out in the order written, each exactly once.
* ``wr_gray`` and ``rd_gray`` change in at most one bit per edge of their own clock.

Timing
------

Write to read, ``SYNC_STAGES = 2``, a word ``A`` written into an empty FIFO at write edge
``W``; ``g`` is the write pointer's Gray code before the write, ``g+1`` the next code::

   write edge       W     W+1
   wr_en            1     .
   wr_data          A     .
   wr_full          0     0
   wr_gray          g     g+1

   read edge        R1    R2    R3    R4    R5         (R1: first read edge after W)
   wr_gray_sync     g     g     g+1   g+1   g+1
   rd_empty         1     1     1     0     1
   rd_data          x     x     x     A     x
   rd_en            .     .     .     1     .          (A is read at R4)

The first stage of the read-side synchronizer captures ``g+1`` at ``R1``, the second at
``R2``; the read logic sees it at ``R3`` and loads ``rd_data`` and ``rd_empty``, and the
user sees them at ``R4``. In general the word can be read from edge ``R1 + SYNC_STAGES + 1``
on, between ``SYNC_STAGES + 1`` and ``SYNC_STAGES + 2`` read periods after ``W``.

Read to write (freeing a slot), ``SYNC_STAGES = 2``, a full FIFO read at read edge ``R``::

   read edge        R     R+1
   rd_en            1     .
   rd_empty         0     .
   rd_gray          r     r+1

   write edge       W1    W2    W3    W4         (W1: first write edge after R)
   rd_gray_sync     r     r     r+1   r+1
   wr_full          1     1     1     0
   wr_en            .     .     .     1          (the freed slot is written at W4)

Filling and emptying take effect at once::

   write edge       W     W+1   W+2
   wr_en            1     1     1
   wr_full          0     1     1      (the write at W made DEPTH words; W+1, W+2 dropped)

   read edge        R     R+1
   rd_en            1     1
   rd_empty         0     1           (the read at R took the last known word; R+1 ignored)

.. table:: Latencies, in edges of the named clock (ideal simulation; one more in silicon)

   ======================================= ================================= ==============
   event                                   effect                            at edge
   ======================================= ================================= ==============
   write at ``W`` into an empty FIFO       ``rd_empty`` low, ``rd_data``     ``R1 + S + 1``
                                           valid (first read possible)
   write at ``W`` that fills the FIFO      ``wr_full`` high                  ``W + 1``
   read at ``R`` of a full FIFO            ``wr_full`` low (first write      ``W1 + S + 1``
                                           possible)
   read at ``R`` of the last known word    ``rd_empty`` high                 ``R + 1``
   ======================================= ================================= ==============

``S`` is ``SYNC_STAGES``. ``R1`` and ``W1`` are the first edge of the other clock after
the event; in silicon, with the crossing constrained as in section 4, each of them may be
one edge later.

Throughput and minimum depth
----------------------------

Each side moves one word per edge of its own clock: back-to-back writes while ``wr_full``
is low, back-to-back reads while ``rd_empty`` is low. Full throughput means that the slower
side never waits: a slow writer writing at every edge never sees ``wr_full``, or a slow
reader reading at every edge never sees ``rd_empty``, while the faster side keeps up.

That holds when the FIFO covers the round trip: a slot written by the slow side must be
read and reported free (or a slot freed by the slow side must be refilled and reported
written) within ``DEPTH - 1 - S`` periods of the slow clock. With ``r = T_fast / T_slow``
(at most 1) and ``L`` the number of extra cycles the fast side's user takes to react to
``rd_empty`` or ``wr_full`` (0 when its enable is driven combinationally from the flag),
the ideal simulation, in which no two edges coincide, needs::

   (S + 2 + L) * r  <=  DEPTH - 1 - S

For silicon allow one more edge on each crossing (metastable resolution and the path delay
allowed by section 4), which turns ``S`` into ``S + 1`` on both sides::

   (S + 3 + L) * r  <=  DEPTH - 2 - S

.. table:: Smallest ``DEPTH`` for full throughput, ``SYNC_STAGES = 2``, ``L = 0``

   ================================= ============ ============ ==============================
   clock ratio (slow : fast)         ideal        silicon      power of two (silicon)
   ================================= ============ ============ ==============================
   100 MHz : 500 MHz (``r = 0.2``)   4            5            8
   250 MHz : 500 MHz (``r = 0.5``)   5            7            8
   equal frequencies (``r = 1``)     7            9            16
   ================================= ============ ============ ==============================

The cell takes powers of two only; the first two columns are the smallest integers. The
ideal column was also found by a cycle model of the behaviour above, run once over a
sweep of clock phases at these ratios with ``SYNC_STAGES`` 2 and 3 (it agreed with the
formula at ``L = 0``; it is not one of the tests).

The port controllers cross at 100 MHz against 500 MHz with ``DEPTH = 8`` and
``WIDTH = 9``: the silicon figure is 5, and the formula leaves room for the fast side to
react up to ``L = 15`` cycles late. The figures hold in both directions (slow writer and
fast reader as in the input port controller, fast writer and slow reader as in the output
port controller); the formula is the same with the roles exchanged.

Reset
-----

.. table:: Reset values and the reset that clears them

   ======================================== ============= ================
   state                                    reset value   reset
   ======================================== ============= ================
   write pointer, its Gray code             0             ``wr_rst_n``
   ``wr_full``                              0             ``wr_rst_n``
   read pointer synchronizer (write side)   0             ``wr_rst_n``
   read pointer, its Gray code              0             ``rd_rst_n``
   ``rd_empty``                             1             ``rd_rst_n``
   write pointer synchronizer (read side)   0             ``rd_rst_n``
   storage, ``rd_data``                     not reset     --
   ======================================== ============= ================

The two resets must be asserted together: their low intervals overlap. No number of
clock cycles is needed for the overlap, since both sides clear asynchronously; a block
that uses the FIFO states its own minimum. When one reset falls before the other, the side
still running is undefined from the first fall until its own reset falls: its flags,
``rd_data`` and the words it writes or reads may be anything, as for a reset of one side
alone (below), and nothing of that gap survives the second reset. The two releases may
come in any order, each
synchronous to its own clock. A side released first works normally: a writer fills the
FIFO up to ``DEPTH`` words while the reader is still in reset, a reader sees it empty while
the writer is in reset. The synchronizer of a side in reset holds 0 and captures the other
side's pointer from its first edge after release; that pointer is a valid Gray code at
every instant, so the capture is safe.

Resetting one side alone while the other runs is not supported. The reset side's pointer
jumps to 0, a change of several bits at the other side's synchronizer; the running side
may then see an invalid pointer and report words that were never written, lose words or
see full or empty wrongly. The FIFO is consistent again once both sides have been reset
together. The bound checker flags a reset of one side that is released without the other
side having been in reset at the same time.

Internal names
--------------

For the bound checker and for proofs that look inside:

.. table:: Internal signals of ``ucs_lib_async_fifo``

   ============================= ============ ===============================================
   signal                        width        meaning
   ============================= ============ ===============================================
   ``lib_fifo_wr_bin_q``         ``PTR_W``    write pointer (``wr_ptr``), binary
   ``lib_fifo_wr_gray_q``        ``PTR_W``    its Gray code (``wr_gray``), the synchronizer
                                              input on the read side
   ``lib_fifo_rd_gray_sync``     ``PTR_W``    read pointer's Gray code in the write domain
   ``lib_fifo_rd_bin_q``         ``PTR_W``    read pointer (``rd_ptr``), binary
   ``lib_fifo_rd_gray_q``        ``PTR_W``    its Gray code (``rd_gray``)
   ``lib_fifo_wr_gray_sync``     ``PTR_W``    write pointer's Gray code in the read domain
   ``lib_fifo_wr_full_q``,       1            the flags' flops (``wr_full``, ``rd_empty``)
   ``lib_fifo_rd_empty_q``
   ``lib_fifo_rd_data_q``        ``WIDTH``    the output word (``rd_data``)
   ``lib_fifo_mem_q``            ``DEPTH`` x  storage, written by ``wr_clk``
                                 ``WIDTH``
   ``u_wr_gray_sync``,           --           the two ``ucs_lib_sync`` instances (read side,
   ``u_rd_gray_sync``                         write side)
   ============================= ============ ===============================================

4. Clock-domain crossing: constraints for synthesis, timing and layout
======================================================================

Every path from a flop of one clock to a flop of another is inside a library cell: a
``ucs_lib_sync`` first stage (the Gray pointers of the FIFOs, and single bits a block
synchronizes itself), and the FIFO's storage read, from the storage flops through the read
multiplexer into ``rd_data``. Those paths are neither false nor single-cycle. They must be
short and of similar length:

* The bits of a Gray pointer must arrive with less skew than one period of the source
  clock, or two successive codes can mix into a third, invalid one.
* A storage word is loaded into ``rd_data`` at least ``SYNC_STAGES`` read periods after it
  was written; its path must be shorter than that.
* A crossing path adds its delay to the crossing latency; the depth figures above allow one
  destination period.

What an integrator puts in the SDC, for each pair of asynchronous clocks (here ``clk`` at
500 MHz and ``line_clk`` at 100 MHz, ASAP7 units of picoseconds)::

   # Crossings are inside ucs_lib_sync and ucs_lib_async_fifo only (doc: library cells,
   # section 4). Bound to the shorter period: Gray skew under one source period, FIFO word
   # stable before the read side loads it. Clock insertion delay does not count.
   set ucs_cdc_max 2000
   set_max_delay $ucs_cdc_max -ignore_clock_latency -from [get_clocks line_clk] -to [get_clocks clk]
   set_max_delay $ucs_cdc_max -ignore_clock_latency -from [get_clocks clk] -to [get_clocks line_clk]
   # No hold relation exists between asynchronous clocks.
   set_false_path -hold -from [get_clocks line_clk] -to [get_clocks clk]
   set_false_path -hold -from [get_clocks clk] -to [get_clocks line_clk]

Do not declare the two clocks asynchronous with ``set_clock_groups -asynchronous`` and do
not put a set-up false path on the crossing: either removes the bound, and the tool may
then route a Gray bit or a storage word arbitrarily long. The clock-to-clock form catches
every crossing path because only these cells cross; a block that adds a crossing of its own
(it may not) would need its own exception.

For synthesis and layout:

* The synchronizer flops are ordinary flops of the library (ASAP7 has no synchronizer
  cell); nothing may be placed between two stages of one bit, and synthesis must neither
  retime, duplicate nor merge them. The stock flow does none of these with the project's
  settings (no retiming, ``-noabc``).
* Place the stages of each bit next to each other; a long wire between the stages eats the
  resolution time.
* The first stage of each synchronizer is ``lib_sync_meta_q``, the others
  ``lib_sync_chain_q``, in every ``ucs_lib_sync`` instance; a CDC review or a placement
  group can find them by those names.
* The mean time between failures is not computed: the platform has no metastability data.
  ``SYNC_STAGES = 3`` adds a period of resolution time at the cost of one edge on each
  crossing (redo the depth figure).

5. ``ucs_lib_crc8``: CRC-8 step
===============================

One byte of the CRC-8 with generator ``G(x) = x^8 + x^2 + x + 1`` (0x07 with the ``x^8``
term implied), MSB first: the CRC register and one data byte in, the next register value
out, combinational. A unit chains it one byte per clock through its own register; the cell
fixes neither the initial value nor a final XOR, which belong to the user (the HEC, the
fabric link CRC).

.. table:: Ports (no parameters)

   ============= ===== ======= ===================================================
   port          dir   width   meaning
   ============= ===== ======= ===================================================
   ``crc_in``    in    8       CRC register before the byte
   ``crc_data``  in    8       data byte; bit 7 is the first bit on the line
   ``crc_out``   out   8       CRC register after the byte
   ============= ===== ======= ===================================================

Definition. Bit ``k`` of a register is the coefficient of ``x^k``. The byte is shifted in
most significant bit first, the order in which the header bits go on the line (within each
octet the most significant bit first). Bit-serially, for each data
bit ``d`` from bit 7 down to bit 0: ``feedback = crc[7] ^ d``, ``crc = (crc << 1) mod 2^8``,
and if ``feedback`` then ``crc = crc ^ 0x07``. Equivalently,
``crc_out(x) = ((crc_in(x) + crc_data(x)) * x^8) mod G(x)``: the step depends only on
``v = crc_in ^ crc_data``::

   crc_out[7] = v[7] ^ v[6] ^ v[5]
   crc_out[6] = v[6] ^ v[5] ^ v[4]
   crc_out[5] = v[5] ^ v[4] ^ v[3]
   crc_out[4] = v[4] ^ v[3] ^ v[2]
   crc_out[3] = v[7] ^ v[3] ^ v[2] ^ v[1]
   crc_out[2] = v[6] ^ v[2] ^ v[1] ^ v[0]
   crc_out[1] = v[6] ^ v[1] ^ v[0]
   crc_out[0] = v[7] ^ v[6] ^ v[0]

The deepest output is an XOR of eight input bits: three levels of two-input XOR when
balanced. Yosys without ABC (``synth -noabc``, the flow's setting) maps the bit-serial
description to 24 two-input XORs, five levels deep. At the clock budget of about ten gate
levels a stage holds one step with the user's register and input select, and two at most;
a unit that needs more bytes per clock pipelines them.

Uses
----

* **HEC (ITU-T I.432, "Header error control").** ``crc = 0x00``; four steps over the
  header octets 1 to 4 in order; ``HEC = crc ^ 0x55`` (the coset). A receiver checks a
  header by recomputing; equivalently, one fifth step over ``HEC ^ 0x55`` gives the
  syndrome, zero for a correct header (``step(c, c) = 0``), and a single-bit error gives a
  syndrome that identifies the bit, the basis of the I.432 correction mode.
* **Fabric link CRC.** ``crc_in`` of the first step is the link's initial value, one step
  per byte over bytes 3 to 55 of the fabric cell (53 steps), then the link's final XOR;
  both values are the fabric link specification's, not this cell's.

Worked examples (each value computed twice, bit-serially and from the equations above, in
Python)::

   step          crc_in  crc_data  crc_out
   --------------------------------------
   single byte   0x00    0x01      0x07
   idle header   0x00    0x00      0x00
                 0x00    0x00      0x00
                 0x00    0x00      0x00
                 0x00    0x01      0x07     HEC = 0x07 ^ 0x55 = 0x52
   header        0x00    0x12      0x7E
   12 34 56 78   0x7E    0x34      0xF1
                 0xF1    0x56      0x7C
                 0x7C    0x78      0x1C     HEC = 0x1C ^ 0x55 = 0x49

The idle cell's header ``0x00 0x00 0x00 0x01`` has the HEC ``0x52``, the value I.432 gives
for it.

6. ``ucs_lib_ram_sp``: one-port RAM wrapper
===========================================

One port, one clock, no write mask, read latency 1: the shape of the ASAP7 fakeram macros.
The wrapper holds the project's own behavioural model. Built with ``UCS_RAM_MACROS``
defined (the layout flow), an array of more than 4,096 bits tiles ``fakeram7_256x32``
macros instead: columns of 32 bits, rows of 256 words, the unused bits of the last column
tied to 0, an array shallower than 256 words in the macros' low words, and a registered
row select for the read multiplexer. Smaller arrays stay flops, in the layout too. The
macro's own simulation model is the flow's; the project has none in its file lists.

.. table:: Parameters

   ============= ============== ==================== ==========================================
   parameter     values         default              meaning
   ============= ============== ==================== ==========================================
   ``WIDTH``     >= 1           32                   bits per word
   ``DEPTH``     >= 2           256                  words
   ``ADDR_W``    >= log2(DEPTH) ``$clog2(DEPTH)``    address bits; leave at the default
   ============= ============== ==================== ==========================================

.. table:: Ports

   ============== ===== ============ ============= ============================================
   port           dir   width        reset value   meaning
   ============== ===== ============ ============= ============================================
   ``clk``        in    1            --            clock
   ``ram_en``     in    1            --            access at this edge
   ``ram_we``     in    1            --            with ``ram_en``: 1 write, 0 read
   ``ram_addr``   in    ``ADDR_W``   --            word address, below ``DEPTH``
   ``ram_wdata``  in    ``WIDTH``    --            word to write
   ``ram_rdata``  out   ``WIDTH``    not reset     word read at the previous edge
   ============== ===== ============ ============= ============================================

Behaviour, at every edge ``t``:

.. table:: One-port RAM, per edge

   ============================ ================================ ===========================
   ``ram_en``, ``ram_we`` (t)   memory after ``t``               ``ram_rdata(t+1)``
   ============================ ================================ ===========================
   1, 0 (read)                  unchanged                        ``mem[ram_addr(t)]``
   1, 1 (write)                 ``mem[ram_addr(t)] = wdata(t)``  undefined
   0, --                        unchanged                        undefined
   ============================ ================================ ===========================

Read data is defined only in the cycle after a read. The behavioural model drives X in
every other cycle (random values under Verilator's ``--x-assign unique``), so a design that
relies on the output holding, or on reading during a write, shows it in simulation. The
macros may behave otherwise; no design may rely on it. There is no reset: the memory's
contents after power-up are unknown, and a unit that needs defined contents clears them
itself. A unit that shares the port between a writer and a reader arbitrates word-wide
accesses and shows in its own specification that the bandwidth suffices.

The model has no timing. In the layout the macro's clock-to-output is long compared with a
flop's; a user registers ``ram_rdata`` before heavy logic.

7. ``ucs_lib_prbs31``: PRBS-31 byte step
========================================

Eight bits of the pseudo-random binary sequence of ITU-T O.150 with the generator
``x^31 + x^28 + 1``, combinational: the 31-bit register in, the register after eight shifts
and the eight new sequence bits out. The traffic generator fills cell payloads with it and
the traffic checker regenerates them, so both use this one definition; the seed belongs to
the user.

.. table:: Ports (no parameters)

   ============== ===== ======= ==========================================================
   port           dir   width   meaning
   ============== ===== ======= ==========================================================
   ``prbs_in``    in    31      register before the step; non-zero
   ``prbs_out``   out   31      register after eight shifts
   ``prbs_byte``  out   8       the eight new sequence bits, the first in bit 7; equal to
                                ``prbs_out[7:0]``
   ============== ===== ======= ==========================================================

Definition (Fibonacci form). For each of eight shifts: ``b = r[30] ^ r[27]`` (the outputs of
stages 31 and 28), ``r = {r[29:0], b}``; ``b`` is the next bit of the sequence. After eight
shifts the new bits sit in ``r[7:0]`` with the first one in bit 7, so ``prbs_byte`` is the
new register's low byte and the sequence is sent most significant bit first. The output is
not inverted (assumption P1 below). The step is linear and invertible: a zero register stays
zero and a non-zero one never becomes zero, so a user seeds it with a non-zero value.

Every output bit is one register bit or one two-input XOR of register bits:
``prbs_out[k]`` for ``k >= 8`` is ``prbs_in[k-8]``, and the new bits are
``b_j = prbs_in[30-j] ^ prbs_in[27-j]``, ``j = 0 .. 7`` (``b_0`` the first, in bit 7):
within eight shifts no new bit reaches the taps, so a step is one level of XOR.

Worked examples (computed bit-serially in Python, and checked to be
linear over 1,000 random register pairs)::

   prbs_in       prbs_out      prbs_byte   note
   0x00000001    0x00000100    0x00        the single bit moves up eight stages
   0x01000000    0x00000012    0x12        bits 27 and 30 have reached the taps
   0x5A404085    (the traffic generator's worked seed, its specification "Test cell")
                               0x10, then 0x84 0x89 0x5B 0x29 0x41 for five more steps

.. table:: Assumption

   ==== ========================================================= ==================================
   id   choice                                                    reason
   ==== ========================================================= ==================================
   P1   the sequence bits are used as generated, not inverted      O.150's instruments invert some
                                                                  sequences on the line; inside a
                                                                  cell's payload inversion adds no
                                                                  detection, and one stated form
                                                                  lets generator and checker agree
   ==== ========================================================= ==================================

8. Bound checkers
=================

``rtl/checkers/ucs_lib_<cell>_bind.sv`` binds one checker into every instance of its cell,
one bind file per cell, so that a block's checker list names the cells the block uses (a
bind to a module absent from the design is an error in slang); every checker and bind file
has an include guard, so that a bench may read several blocks' lists.
``rtl/checkers/lib_checkers.f`` lists all of them for the cells' own benches. All assertions are concurrent SVA, or immediate
assertions in clocked or event blocks, and report with ``$error``.

.. table:: Checkers

   ============================ =================================================================
   checker                      asserts
   ============================ =================================================================
   ``ucs_lib_sync_chk``         a multi-bit ``sync_in`` changes in at most one bit per change (a
                                Gray code; checked on every change of the input, so no source
                                clock is needed), except a change to all zeros (the source's
                                reset, judged by the FIFO checker) and changes while the
                                destination is in reset; ``sync_out`` is 0 in reset and equals
                                ``sync_in`` of ``STAGES`` edges earlier
   ``ucs_lib_async_fifo_chk``   user: no ``wr_en`` while ``wr_full``, no ``rd_en`` while
                                ``rd_empty``, no reset of one side alone (checked from the
                                first time both resets are seen high together); design: each
                                Gray pointer changes in at most one bit per edge of its own clock
                                (not judged at the edge after a reset pulse that no edge sampled,
                                which cleared the pointer unseen) and is the Gray code of its
                                binary pointer, the number of words
                                ``wr_ptr - rd_ptr`` never exceeds ``DEPTH`` (checked at both
                                clocks, so a reader passing the writer is caught as well),
                                ``wr_full`` low implies room, ``rd_empty`` low implies a word
   ``ucs_lib_ram_sp_chk``       ``ram_en`` is never unknown; while it is high, ``ram_we`` and
                                ``ram_addr`` are known and ``ram_addr`` is below ``DEPTH``
   ``ucs_lib_crc8_chk``         ``crc_out`` is known whenever both inputs are (a sanity check;
                                the step is a fixed XOR network, checked by its tests, not by an
                                invariant)
   ``ucs_lib_prbs31_chk``       the outputs are known whenever the input is; a non-zero register
                                never steps to zero; ``prbs_byte`` is ``prbs_out[7:0]``
   ============================ =================================================================

Unknown-value checks fire only in a four-state simulator. Verilator is two-state: there
they cannot fire, and the address range, user and design checks are the ones that work.
The checkers have no cover points: a user such as the input port controller legitimately
never fills its FIFO, and the cells' own benches carry the cover points of their tests.

9. Checks
=========

Each cell is a lint and elaboration top of ``tests/cases/lib.configs`` (``make
lint.verilator.top.<cell> lint.slang.top.<cell> elab.top.<cell>``, part of ``make lint``
and ``make elab``): Verilator ``-Wall``, slang and Yosys with no latch, loop, undriven or
multiply driven net. The FIFO is checked there at ``WIDTH = 9``, ``DEPTH = 8``,
``SYNC_STAGES = 2``, the synchronizer at ``WIDTH = 4``.

Tests (``make test-lib``, written from this specification alone, independently of the
RTL): the FIFO against a cycle model of section 3 and a queue at clock ratios 1:5,
1:2, 1:1, near 1 and the reverse, with random phase; the latencies of the timing table
measured directly; full throughput at the minimum depths of the depth table; every reset
pattern section 3 allows and random initial state; unqualified enables. The synchronizer
against a shift-register model at 2 and 3 stages; the CRC-8 step on all 65,536 register and
byte pairs against a bit-serial computation and a polynomial division, chains, and the
worked values of section 5; the RAM wrapper against a memory model, with its read data
checked undefined outside the cycle after a read; the PRBS-31 step against a bit-serial
computation on random and single-bit registers, chains, and the worked values of section 7.

Proofs (``make formal``): ``formal/ucs_lib_async_fifo.sby`` with two free clocks, both
resets asserted together and released in either order, at DEPTH 2 and 4 with 2 and 3
synchronizer stages: no overflow or underflow, conservative flags, words out in the order
written, one-bit Gray steps; cover tasks reach full, empty after full and pointer wrap. The
proofs are safety properties only: a FIFO whose flags stuck at full or empty would pass them
(the simulation tests catch it).
