=====================================
Corsham-MBIST interface specification
=====================================

Corsham-MBIST tests, diagnoses and repairs the 64 SRAMs and two NOR-flash banks
of the zonal SoC. This page fixes everything that can be seen at ``cmb_top``'s
ports and in its register space, so that a reference model and the
bus-functional models can be written from it alone. Where two requests can
meet on one register or resource, the outcome is given. The internal
interfaces between units close the page, because designers of neighbouring
units build against them.

All registers are 32 bits wide in a space of 16-bit byte addresses. Bit 0 is
the least significant bit, and vectors are packed little-endian (element 0 in
the low bits). "Cycle" means a ``clk`` cycle unless TCK is named.

Top-level ports
---------------

Every port of ``cmb_top`` is listed here at its final width. The packed memory
buses are described in `Memory inventory`_, which gives the offset of each
instance's field.

Clocks, resets and summary
~~~~~~~~~~~~~~~~~~~~~~~~~~

============== === ===== ======= =============================================
Port           Dir Width Domain  Meaning and value in reset
============== === ===== ======= =============================================
clk            in  1             test clock, 450 MHz
rst_n          in  1     async   warm reset of the ``clk`` domain, active low
por_n          in  1     async   power-on reset, active low; also resets all
                                 that ``rst_n`` resets, plus the repair state
tck            in  1             TCK, 50 MHz
trst_n         in  1     async   TAP reset, active low
tms            in  1     tck     test mode select
tdi            in  1     tck     test data in
tdo            out 1     tck     test data out, changes on falling TCK; 0 in
                                 reset
tdo_en         out 1     tck     high in Shift-IR and Shift-DR only
bist_busy      out 1     clk     scheduler running; 0 in reset
bist_done      out 1     clk     ``SCHED_STATUS.done``; 0 in reset
bist_fail      out 1     clk     ``SCHED_STATUS.fail``; 0 in reset
irq            out 1     clk     ``IRQ_STATUS & IRQ_ENABLE`` is nonzero; 0 in
                                 reset
fuse_autoload  in  1     static  strap: load the repair chain after ``por_n``
============== === ===== ======= =============================================

APB
~~~

APB4, synchronous to ``clk`` (there is no separate PCLK).

========= === ===== =====================================================
Port      Dir Width Meaning
========= === ===== =====================================================
psel      in  1
penable   in  1
pwrite    in  1
paddr     in  16    byte address
pwdata    in  32
pstrb     in  4     must be 4'b1111 on writes
pprot     in  3     ignored
prdata    out 32    0 except in the last cycle of a read
pready    out 1
pslverr   out 1
========= === ===== =====================================================

SRAM pins
~~~~~~~~~

The functional side (``func_*``) comes from the SoC logic, the memory side
(``mem_*``) goes to the memory macros, and ``mem_rdata`` comes back from them.
The collar passes ``func_*`` to ``mem_*`` unchanged whenever it is not in test,
so functional timing sees a two-input mux. Read data is not routed back
through the block, because the SoC takes it from the macro directly.

=========== === ============ ================================================
Port        Dir Width        Meaning
=========== === ============ ================================================
func_me     in  64 (66)      chip enable (two-port: read enable)
func_we     in  64 (66)      write enable (two-port: write port enable)
func_addr   in  700 (716)    address (two-port: read address)
func_waddr  in  184          two-port write address
func_wdata  in  4352 (4482)  write data
func_bmask  in  3328         bit write mask, 1 = bit written
mem_me      out 64 (66)      as ``func_me``, to the macro
mem_we      out 64 (66)
mem_addr    out 700 (716)
mem_waddr   out 184
mem_wdata   out 4352 (4482)
mem_bmask   out 3328
mem_rdata   in  4352 (4482)  read data from the macro
mem_test    out 64 (66)      the collar drives the macro from its test
                             registers; 0 in reset
mem_repair  out 1008         repair port bundle of each repairable instance
=========== === ============ ================================================

A width in parentheses is that of release 1.3, in which the two TCAMs of
`Ternary CAM`_ join these buses through their read/write port.

In reset ``mem_*`` equal ``func_*`` (from the first rising edge of ``clk`` with
``rst_n`` low), and ``mem_repair`` keeps its value unless ``por_n`` is low, in
which case it is 0. This holds for the search pins below as well.

TCAM search pins (release 1.3)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each TCAM adds a search port beside its read/write port. The collar muxes
``func_search`` and ``func_key`` onto the macro like the other pins, and the
three results pass straight through the block to the functional side, with
no flop and no mux, in every mode. While a TCAM is in test the functional
side therefore sees the results of the test's searches and must ignore them.

============== === ===== ===================================================
Port           Dir Width Meaning
============== === ===== ===================================================
func_search    in  2     search enable of each TCAM
func_key       in  64    search key, 32 bits a TCAM
func_hit       out 2     ``mem_hit``, passed through
func_multi_hit out 2     ``mem_multi_hit``, passed through
func_index     out 16    ``mem_index``, passed through
mem_search     out 2     as ``func_search``, to the macro
mem_key        out 64
mem_hit        in  2     some valid entry matches the key
mem_multi_hit  in  2     two or more valid entries match the key
mem_index      in  16    lowest matching entry, 8 bits a TCAM
============== === ===== ===================================================

Flash and fuse ports
~~~~~~~~~~~~~~~~~~~~

Bank ``b`` uses bit ``b`` of the one-bit ports and slice ``[w*b +: w]`` of the
wider ones. The protocols are in `Bank protocol and model`_ and `Repair chain and fuse
controller`_.

============== === ===== ==================================================
Port           Dir Width Meaning
============== === ===== ==================================================
fl_cmd_valid   out 2     command strobe to the bank
fl_cmd         out 6     3-bit command code per bank
fl_addr        out 32    16-bit word address per bank
fl_wdata       out 128   64-bit program data per bank
fl_pulse       out 2     program or erase pulse enable
fl_test        out 2     the flash collar drives the bank from the BIST
fl_rdata       in  128   read data per bank
fl_busy        in  2     bank busy
flf_cmd_valid  in  2     functional side, passed to ``fl_*`` when not in test
flf_cmd        in  6
flf_addr       in  32
flf_wdata      in  128
flf_pulse      in  2
fuse_req       out 1     transfer request to the fuse controller
fuse_write     out 1     1 store, 0 load
fuse_shift     out 1     one chain bit moves this cycle
fuse_sdo       out 1     serial data to the fuse controller
fuse_ack       in  1     fuse controller ready or done
fuse_sdi       in  1     serial data from the fuse controller
============== === ===== ==================================================

Memory inventory
----------------

The chip has seven memory types, and release 1.3 adds an eighth, the ternary
CAM of type H. Every dimension is a power of two. A logical
address is split by the type's scrambling table into a physical bank, row and
column (the column mux select), and data bit ``i`` of column ``c`` sits on
physical bit line ``pcol(i, c)``.

==== ================ ========== ===== ==== === ==== ===== ===== ==== ==========
Type Use              Words x    Banks Rows Mux Port I / O Addr  Mask Repairable
                      bits                                 bits
==== ================ ========== ===== ==== === ==== ===== ===== ==== ==========
A    data array       16384x144  4     512  8   1    2 / 1 14    yes  yes
B    tag array        4096x72    1     1024 4   1    1 / 1 12    yes  yes
C    register file    512x32     1     512  1   1R1W 0 / 0 9     no   no
D    packet buffer    8192x72    2     1024 4   1    1 / 0 13    yes  yes
E    descriptor RAM   2048x64    1     256  8   1    0 / 1 11    yes  no
F    crypto buffer    1024x128   1     512  2   1R1W 3 / 2 10    no   no
G    scratch RAM      512x32     1     256  2   1    0 / 0 9     yes  no
H    TCAM (1.3)       256x65     1     256  1   1+S  1 / 1 8     no   no
==== ================ ========== ===== ==== === ==== ===== ===== ==== ==========

I and O are the macro's input and output pipeline stages. Port 1+S is a
read/write port and a search port. The type code used in registers is 0 for A
up to 6 for G, and 7 for H.

The 64 SRAM instances are numbered ``16 * group + collar``. The flash banks
take the numbers 64 and 65 in the weight table, so the two TCAMs of release
1.3, collars 16 and 17 of group 2, are instances 66 and 67. Four groups share
a sequencer each.

===== ===================== ============================= ===========
Group Use                   Collars                       Widest word
===== ===================== ============================= ===========
0     CPU cluster 0         0-3 A, 4-7 B, 8-15 C          144
1     CPU cluster 1         0-3 A, 4-7 B, 8-15 C          144
2     network               0-7 D, 8-15 E, 16-17 H (1.3)  72
3     DMA and security      0-3 F, 4-7 E, 8-15 G          128
===== ===================== ============================= ===========

The limits that the inventory sets change with release 1.3 as follows. Every
table, bus and field sized by them follows.

============================== =========== ===========
Limit                          Release 1.2 Release 1.3
============================== =========== ===========
RAM instances (SRAM and TCAM)  64          66
memory types                   7           8
collars in a group             16          16, and 18 in group 2
weights (RAM and flash)        66          68
collar index width             4 bits      5 bits
============================== =========== ===========

The 24 repairable instances (groups 0 to 2, collars 0 to 7) take repair index
``r`` 0 to 23 in instance order.

Packed buses
~~~~~~~~~~~~

Each packed bus holds the field of every instance that has it, in instance
order, with no gaps. An instance's slice starts at the sum of the widths of
the lower-numbered instances that have the field.

========================== ============================== ============ ==============
Bus                        Instances                      Total        Width each
========================== ============================== ============ ==============
``func_me``, ``func_we``,  all                            64 (66)      1
mem_me, mem_we, mem_test
``func_addr``, mem_addr    all                            700 (716)    address bits
``func_waddr``, mem_waddr  two-port (C, F)                184          address bits
``func_wdata``, mem_wdata, all                            4352 (4482)  word width
mem_rdata
``func_bmask``, mem_bmask  with bit mask (A, B, D, E, G)  3328         word width
``mem_repair``             repairable (A, B, D)           1008         42
``func_search``,           TCAM (H, release 1.3)          2            1
mem_search
``func_key``, mem_key      TCAM (H, release 1.3)          64           32
``func_hit``, mem_hit,     TCAM (H, release 1.3)          2            1
``func_multi_hit``,
mem_multi_hit
``func_index``, mem_index  TCAM (H, release 1.3)          16           8
========================== ============================== ============ ==============

A total in parentheses is that of release 1.3. For example, instance 4 (group
0, collar 4, type B) has its address at ``mem_addr[67:56]`` (four type A
instances of 14 bits come first) and its data at ``mem_wdata[647:576]``. In
release 1.3 instance 66, the first TCAM, follows instance 63 directly, because
the flash banks have none of these fields. It has its enables at bit 64, its
address at ``mem_addr[707:700]``, its word at ``mem_wdata[4416:4352]``, its key
at ``mem_key[31:0]`` and its index at ``mem_index[7:0]``.
``rtl/include/cmb_memory_map.vh`` computes every offset as a constant
function, and both the RTL and the testbench take them from there.

Scrambling tables
~~~~~~~~~~~~~~~~~

The physical coordinate is a bank ``b``, a row ``r`` and a column ``c`` at the
type's own widths. Three steps map it to the logical address and bit lines.

1. Row mirroring. A type with mirroring complements the row bits in its
   mirror mask whenever its mirror condition bit is 1. This gives ``r'``.
   Mirroring is its own inverse, because the condition bit is never in the
   mask.
2. Address permutation. Logical address bit ``L[k]`` is the physical bit named
   in the table, with rows taken from ``r'``.
3. Data interleave. Data bit ``i`` in column ``c`` sits on physical bit line
   ``pcol = i * mux + c``. With mirrored interleave, odd bits use
   ``pcol = i * mux + (mux - 1 - c)`` instead. The paired interleave of type H
   puts the value and care cells of key bit ``k`` side by side: data bit ``k``
   (value) on ``pcol = 2k``, data bit ``32 + k`` (care) on ``pcol = 2k + 1``,
   for ``k`` from 0 to 31, and data bit 64 (valid) on ``pcol = 64``.

A cell stores inverted data when its inversion bit is 1. The inversion bit is
a physical row bit, a physical bit-line bit, or none.

==== ===================================== =============== ========== ====================
Type L[msb] ... L[0]                       Mirror          Interleave Inverted cells
==== ===================================== =============== ========== ====================
A    b1 r'8 r'7 r'6 r'5 r'4 r'3 r'2 r'0    b0 = 1: r' =    mirrored   ``pcol[1] = 1``
     r'1 c2 b0 c1 c0                       r ^ 9'h1FF
B    r'9 ... r'0 c1 c0                     r9 = 1: r' =    plain      ``r[0] = 1``
                                           r ^ 10'h1FF
C    r8 ... r0                             none            plain      none
D    b0 r'9 ... r'0 c1 c0                  b0 = 1: r' =    mirrored   ``pcol[0] = 1``
                                           r ^ 10'h3FF
E    r'7 ... r'0 c1 c0 c2                  r7 = 1: r' =    plain      ``r[1] = 1``
                                           r ^ 8'h7F
F    r8 ... r0 c0                          none            mirrored   ``pcol[0] = 1``
G    c0 r7 ... r0                          none            plain      none
H    r7 ... r0 (release 1.3)               none            paired     none
==== ===================================== =============== ========== ====================

Read the address column from the most significant bit. For type A,
``L[13] = b1``, ``L[12:6] = r'[8:2]``, ``L[5] = r'[0]``, ``L[4] = r'[1]``,
``L[3] = c2``, ``L[2] = b0`` and ``L[1:0] = c[1:0]``. For type E,
``L[2] = c1``, ``L[1] = c0`` and ``L[0] = c2``.

Type H maps entry ``i`` to physical row ``i``, because its priority encoder
works in physical row order. It has no inverted cells. Inversion that depended
on the row would give entries different value words under one background,
which the expected index of a search cannot allow (see `Array polarity and
element forms`_).

Two cells are physical neighbours when they are in the same bank and differ
by one in ``r`` with the same ``pcol``, or by one in ``pcol`` with the same
``r``. Coupling-fault aggressors in the memory models are always physical
neighbours.

Worked example, type A, logical address 14'h0025 (binary 00 0000 0010 0101):
``c1 c0 = 01``, ``b0 = 1``, ``c2 = 0``, ``r'1 = 0``, ``r'0 = 1``, ``r'[8:2] = 0``,
``b1 = 0``. So ``b = 1``, ``c = 1`` and ``r' = 9'h001``. Bank 1 is mirrored,
so ``r = 9'h1FE``. Data bit 3 sits on ``pcol = 3 * 8 + (7 - 1) = 30``, whose bit
1 is 1, so that cell stores inverted data.

SRAM protocol
-------------

The memory models implement this protocol, and they flag every access that
breaks it.

Single-port macros (types A, B, D, E, G):

==== ==== ====================================================================
me   we   Operation
==== ==== ====================================================================
0    x    idle; ``we``, address and data are don't-care
1    0    read ``addr``
1    1    write ``wdata`` to ``addr`` on every bit whose ``bmask`` bit is 1
==== ==== ====================================================================

Two-port (1R1W) macros (types C and F) read ``addr`` when ``me`` is 1 and
write ``wdata`` to ``waddr`` when ``we`` is 1, both in the same cycle if asked.
A read and a write of the same address in one cycle return the old data. They
have no bit mask, so a write changes every bit.

The read/write port of a TCAM (type H, release 1.3) follows the single-port
table without a bit mask, so a write changes all 65 bits of an entry. Its
search port is given in `TCAM port`_.

The pins are sampled on the rising edge of ``clk``. An operation sampled on
edge ``E`` reaches the array on edge ``E + I`` (``I`` input stages). A write
changes the array on that edge. A read takes the array contents on that edge,
after every write that reached the array on an earlier edge, and its data is
on ``mem_rdata`` from edge ``E + I + O`` until the next read result replaces
it. So with the collar's pins driven from its input register in cycle 1, the
read data is valid in cycle ``2 + I + O``.

A model reports a protocol error for an unknown value on ``me`` or ``we``, an
unknown address or an address out of range while enabled, and an unknown write
data or mask bit that is written.

The repair port of a repairable macro is described in `Repair register and
repair port`_.

Test pipeline and issue schedule
--------------------------------

A run is started by the scheduler. The sequencer issues at most one operation
a cycle on its group's test bus. The operation is captured by each active
collar's input register, which drives the macro pins, and its read data is
compared in the collar.

=========== ==================================================================
Cycle       Stage
=========== ==================================================================
0           sequencer issue register
1           collar input register, memory pins
2 + I + O   read data at the macro output
3 + I + O   collar compare register: fail flag and failing bits
4 + I + O   fail return register at the sequencer (OR of the group's collars)
=========== ==================================================================

For type A (I = 2, O = 1) an element of ``k`` operations over ``N`` words
spans ``k * N + 6`` cycles from its first issue to its last compare register.

Passes
~~~~~~

A run executes the selected program on the group's enabled collars, in one or
more passes. The test cycle counter restarts at 0 in each pass.

* In a parallel run each memory type of the group is one pass, in type order
  (A to G, and H last in release 1.3). Every enabled, valid collar of that
  type receives every operation of the pass at the type's own shape.
* In a sequential run each enabled, valid collar is one pass, in collar order.
* A program that contains a diagnosis element always runs sequentially,
  whatever ``RUN_CFG.sequential`` says.

A pass with no enabled, valid collar is skipped and takes no time. Group 0 in
a parallel run of every collar therefore takes three passes (A, B, C), and in
a sequential run sixteen.

Schedule within a pass
~~~~~~~~~~~~~~~~~~~~~~

The test cycle is the index of the issue slot within the pass. Each operation
takes one slot and each pause cycle takes one slot. Slots follow one another
in consecutive cycles, across address, element and repeat boundaries, with no
idle cycle. A transparent run adds empty slots and a signature check slot,
given in `Transparent runs`_. A stall of the issue credit (diagnosis runs only) holds the next
slot and stops the test cycle, so a stall is not a slot.

The slots of a pass are generated as follows.

.. code-block:: text

   for element e in 0 .. length-1:
     for repeat n in 0 .. repeat_count(e)-1:
       pause_count(e) pause slots
       for each address a in the element's address sequence:
         one slot for each operation 0 .. op_count(e)-1

An element with no operations is a pure pause. Its repeat count multiplies
the pause, so a 16-repeat pure pause of count ``P`` takes exactly ``16 * P``
slots. An element with a pause select of "none", or with a pause register of 0,
has no pause slots.

Pass timing
~~~~~~~~~~~

The sequencer starts a run in the cycle it receives ``start`` from the
scheduler (cycle ``S``). Each pass begins in a cycle ``B``: ``B = S + 1`` for
the first pass, and for every later pass the cycle after the fail return
register of the previous pass's last operation. The pass's slot 0 is in cycle
``B + 3``. After the last pass, the sequencer reports done in the cycle after
the fail return register of the last operation, or in cycle ``B + 1`` when no
pass remains to run.

The last slot of a pass may be a pause slot. The pass then ends as if an
operation had been issued in that slot, so a trailing pause is waited out in
full. Elements without slots take no cycle. A pass without any slot ends as if
an operation had been issued in cycle ``B + 2``. An ordinary run has such
passes when every element of its program is a pure pause with pause select
"none" or a pause register of 0. A run of one such pass on type D reports done
in cycle ``B + 7 + I + O``, which is ``S + 9``.

Test bus operation
~~~~~~~~~~~~~~~~~~

An issued operation carries its physical bank, row and column, read or write,
compare, masked, the element's background and the data polarity (the element
polarity XOR the operation's data value), and its element, operation and
repeat indices. An operation of a search element (release 1.3) also carries
the search flags of `Test bus`_. A pause slot issues nothing.

Abort
~~~~~

An abort from the scheduler in cycle ``A`` stops issue from cycle ``A + 1``.
Operations already issued complete, are compared and count in the collars'
status, and no ``pass_end`` follows. The sequencer reports done in cycle
``A + 5 + I + O``, with I + O the largest of its group, with ``ctrl_error``
and ``SEQ_STATUS.aborted`` set. A collar whose pass did not complete does not
set its done bit.

Address generation
------------------

An element's address order names a fast, a middle and a slow dimension.

================= ====== ======== ======
Order             Fast   Middle   Slow
================= ====== ======== ======
0 row-fast        row    column   bank
1 column-fast     column row      bank
2 bank-fast       bank   row      column
================= ====== ======== ======

The dimensions have the sizes of the pass's memory type. With ``N`` words,
the sequence is built from a composite index ``x`` in ``0 .. N-1``, split as
``fast = x mod Nf``, ``middle = (x / Nf) mod Nm``, ``slow = x / (Nf * Nm)``.

============= ==================================================================
Mode          Composite index of slot ``j`` (``j = 0 .. N-1``, direction up)
============= ==================================================================
0 linear      ``x = j``
1 complement  ``x = j / 2`` for even ``j``, ``x = N - 1 - (j - 1) / 2`` for odd
              ``j``, so each address is followed by its bitwise complement
2 stride      ``x = j``, then the fast coordinate is rotated left by the
              element's stride exponent ``s`` within its ``log2(Nf)`` bits
============= ==================================================================

Direction down runs the direction-up sequence in reverse. In stride mode with
``Nf = 8`` and ``s = 1`` the fast coordinate runs 0, 2, 4, 6, 1, 3, 5, 7. A
stride exponent of 0 is the linear sequence.

Data generation
---------------

The data of an operation is computed per bit from the physical row ``r`` (not
``r'``) and the bit line ``pcol`` of that bit's cell. The background bit is:

===================== =======================================
Background            Bit ``i`` of the word
===================== =======================================
0 solid               0
1 checkerboard        ``r[0] ^ pcol[0]``
2 row stripe          ``r[0]``
3 column stripe       ``pcol[0]``
4 user A              ``USER_BG_A[i]``
5 user B              ``USER_BG_B[i]``
===================== =======================================

The logical data bit is ``background ^ polarity ^ inverted``, where polarity
is the element polarity XOR the operation's data value, and inverted is the
cell's inverted-storage bit. The physical cell therefore holds
``background ^ polarity``, so backgrounds are true physical patterns.

A masked write drives ``USER_MASK`` on the bit mask, so only mask-one bits are
written. A masked read expects the data on mask-one bits and its inverse on
mask-zero bits, which is what a masked write over an inverse background
leaves. An unmasked write drives an all-ones mask. A compare-enabled read
compares every bit of the word. A read without compare updates nothing. In a
search element the masked bit has the meaning that `Search elements`_ gives.

Test validity
-------------

Before a run the sequencer checks the program against every enabled collar.
The test is invalid for a collar when any element with operations has:

1. column-fast order on a memory with column mux 1 (types C and H),
2. bank-fast order on a memory with one bank,
3. stride mode with an exponent at least ``log2`` of the fast dimension's size,
4. a masked operation of an ordinary element (not a search element) on a
   memory without a bit mask (types C, F and H).

A transparent run adds the rules of `Program check`_, which make the test
invalid for every enabled collar, and an ECC run adds rules 5 and 6 of `Run
control and validity`_. Release 1.3 adds three rules for search elements
(see `Search elements`_). The test is also invalid for a collar when:

7. the program holds a search element and the collar is not of type H,
8. the collar is of type H and a search element has a checkerboard or
   row-stripe background,
9. the collar is of type H and a search element with hit searches has a mode
   other than linear, more than one repeat, or neither the up nor the down
   form of `Array polarity and element forms`_.

An invalid collar is skipped. It receives no operation and stays on its
functional port. Its ``STATUS`` reads done and invalid, not pass or fail, and
its ``EXEC_STATUS`` reads skipped. The sequencer sets its bit in
``INVALID_MAP``. In a parallel run all collars of a type share the shape, so
the whole pass of that type is skipped. An invalid collar does not fail the
run.

Microcode
---------

A program has 1 to 32 elements. Element ``e`` of the user program is held in
two registers, ``ELEM_CFG`` at sequencer offset ``0x400 + 8e`` and ``ELEM_OPS``
at ``0x404 + 8e``. ``PROG_LENGTH`` gives the number of elements.

ELEM_CFG
~~~~~~~~

===== ============= ==========================================================
Bits  Field         Meaning
===== ============= ==========================================================
3:0   op_count      operations per address, 0 to 8; 0 makes a pure pause
4     direction     0 up, 1 down
6:5   order         0 row-fast, 1 column-fast, 2 bank-fast
8:7   mode          0 linear, 1 complement, 2 stride
12:9  stride        stride exponent ``s``
15:13 background    0 solid, 1 checkerboard, 2 row stripe, 3 column stripe,
                    4 user A, 5 user B
16    polarity      inverts the element's data
18:17 pause         0 none, 1 to 3 ``PAUSE0`` to ``PAUSE2``
22:19 repeat        repeat count minus 1 (1 to 16 repeats)
23    diagnosis     0 normal, 1 diagnosis mode
24    search        release 1.3: 1 makes a search element, see `Search
                    elements`_; reserved in release 1.2
25    later_match   release 1.3: hit searches expect the later entries to
                    match too; reserved in release 1.2
31:26               reserved, 0
===== ============= ==========================================================

A write with ``op_count`` above 8, order 3, mode 3, background 6 or 7, or a
nonzero reserved bit completes with an error and changes nothing.

ELEM_OPS
~~~~~~~~

Operation ``j`` (0 to 7) is the nibble at bits ``4j+3:4j``. A run ignores the
nibbles at or above ``op_count``.

==== ======== ==============================================================
Bit  Field    Meaning
==== ======== ==============================================================
0    read     1 read, 0 write
1    value    0 background, 1 inverse
2    compare  reads: compare with the expected data; must be 0 for writes
3    masked   masked write or masked read
==== ======== ==============================================================

A nibble with ``read = 0`` and ``compare = 1`` in any position completes the
write with an error and changes nothing, because ``ELEM_CFG`` may be written
after ``ELEM_OPS`` and raise ``op_count``. We write operations in March
notation, so ``r0`` is nibble 4'b0101,
``r1`` is 4'b0111, ``w0`` is 4'b0000 and ``w1`` is 4'b0010.

Default programs
~~~~~~~~~~~~~~~~

Two programs sit in a constant table, and release 1.3 adds a third, the TCAM
sequence of `TCAM sequence`_ (program 3). All three use row-fast order, linear
mode, solid background and polarity 0. Every read compares.

March C- (program 0), normal mode, 10N operations:

======= ========= ========== ===========
Element Direction Operations ELEM_OPS
======= ========= ========== ===========
0       up        w0         32'h0000_0000
1       up        r0 w1      32'h0000_0025
2       up        r1 w0      32'h0000_0007
3       down      r0 w1      32'h0000_0025
4       down      r1 w0      32'h0000_0007
5       up        r0         32'h0000_0005
======= ========= ========== ===========

Diagnosis sequence (program 1), every element in diagnosis mode, 20N
operations and 14 reads per address. Elements 5 and 8 are pure pauses of
``PAUSE0`` for retention.

======= ========= ============= ==============
Element Direction Operations    ELEM_OPS
======= ========= ============= ==============
0       up        w0            32'h0000_0000
1       up        r0 r0 w1 r1   32'h0000_7255
2       up        r1 r1 w0 r0   32'h0000_5077
3       down      r0 w1 r1      32'h0000_0725
4       down      r1 w0 r0      32'h0000_0507
5       pause     PAUSE0        32'h0000_0000
6       up        r0 r0         32'h0000_0055
7       up        w1            32'h0000_0002
8       pause     PAUSE0        32'h0000_0000
9       up        r1 r1         32'h0000_0077
======= ========= ============= ==============

Compare-enabled reads are numbered in program order for March syndromes,
counting each read operation of each element once whatever its repeat count.
The diagnosis sequence numbers its reads 0 to 13, element 1 holding reads 0 to
2. A program with more than 64 compare-enabled reads sets
``SEQ_STATUS.truncated``.

Transparent runs
----------------

A transparent run tests a memory in the field and leaves every word as it
found it, so the safety processor can run it periodically without reloading
the memory. It is selected by ``RUN_CFG.transparent`` and applies to March C-
(program 0) and to the user program (program 2). The memory is offline for
the run exactly as in an ordinary run, and software must keep functional
traffic off it. The scheduler, the power budget, parallel and sequential
passes, directions, address orders, strides, pause elements and repeats all
work as in an ordinary run.

In a transparent run a data value of 0 means the word as found at the
address, and 1 its complement. The element background is ignored.

Transparent March C-
~~~~~~~~~~~~~~~~~~~~

March C- with ``RUN_CFG.transparent`` set skips its initializing element 0 and
runs elements 1 to 5 of the table in `Default programs`_ unchanged, which is
⇑(r0,w1) ⇑(r1,w0) ⇓(r0,w1) ⇓(r1,w0) ⇑(r0). The elements keep their indices 1
to 5 on the test bus, in EXEC_STATUS and in DIAGNOSIS.

Base word
~~~~~~~~~

Every collar holds a base register at its own word width. Within an element
and repeat, the first operation at each address is a read (the program check
below enforces it), and we call it the first read. The sequencer marks it
with ``tb_first``. When the first read's data reaches the collar's compare
stage, the collar loads

.. code-block:: text

   base = mem_rdata ^ {DW{polarity}}

on the clock edge that loads the compare register, where ``polarity`` is the
read's ``tb_polarity``. A first read is never compared, whatever its compare
bit, and it changes no fail field.

Every later operation of the element at that address uses the base in place
of the background:

* a write drives ``base ^ {DW{polarity}}`` on the data pins with an all-ones
  mask;
* a read with its compare bit set expects ``base ^ {DW{polarity}}`` and is
  compared bit by bit, setting the fail fields as in an ordinary run. A read
  without the compare bit compares nothing.

A read issued in the slot right after the first read compares in the first
cycle in which the base holds the new word. The base register's output feeds
that compare directly, so the back-to-back read needs no other forward path.
The base of one address is replaced only by the next first read, which is
issued after every operation of the address.

Issue schedule of a transparent element
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write needs the base in front of the collar's input register in its issue
cycle, and the base holds the word from cycle ``s + D`` on, where ``s`` is the
issue cycle of the first read and

.. code-block:: text

   D = 3 + I + O

for the pass's memory type. The first write at an address is therefore
issued no earlier than slot ``s + D``. With ``j`` the operation index of the
element's first write, the sequencer leaves

.. code-block:: text

   g = max(0, D - j)

empty slots before that write at every address. Elements without a write
have ``g = 0``, and no other slot of the test pass is left empty. An empty
slot issues nothing and counts in the test cycle like a pause cycle.

=========== === === ===== ===========================================
Type        I   O   D     ``g`` for (r0,w1), slots per address
=========== === === ===== ===========================================
A           2   1   6     5, 7
B           1   1   5     4, 6
C           0   0   3     2, 4
D           1   0   4     3, 5
E           0   1   4     3, 5
F           3   2   8     7, 9
G           0   0   3     2, 4
H (1.3)     1   1   5     4, 6
=========== === === ===== ===========================================

The slots of one repeat of a transparent element in the test pass are:

.. code-block:: text

   pause_count(e) pause slots
   for each address a in the element's address sequence:
     for each operation j in 0 .. op_count(e)-1:
       if j is the element's first write: g empty slots
       one slot for operation j

So an element of ``k`` operations over ``N`` words takes ``(k + g) * N``
slots per repeat besides its pause, and on type A it spans ``(k + g) * N + 6``
cycles from its first issue to its last compare register. A type A
(r0,w1) element over 16,384 words takes 7 x 16,384 + 6 = 114,694 cycles,
against 2 x 16,384 + 6 for the same element in an ordinary run.

The gap cannot be filled by reading the next addresses ahead, because that
would put a neighbour's read between this address's read and write and hide
the coupling faults that the element is there to sensitize. Ordinary elements
keep the ``k * N + 6`` figure and their issue with no idle cycle.

Prediction and test passes
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each pass of an ordinary run becomes two passes in a transparent run, with
the same active collars: a prediction pass and then a test pass. Both follow
`Pass timing`_, so the test pass begins in the cycle after the fail return
register of the prediction pass's last slot, and the test cycle restarts at 0
in each. ``pass_predict`` is high for the prediction pass.

The prediction pass is the program with its writes removed and every compare
off. It keeps every element, repeat, pause and address in order, and issues
the element's reads back to back at each address with their own operation
indices and ``tb_first`` on operation 0. Each read feeds
``mem_rdata ^ {DW{polarity}}`` into the collar's signature.

The test pass issues the program as described above and feeds every read word
unchanged into the signature, so a fault-free memory feeds the same sequence
of words in both passes. After the last slot of its program, an operation or
a trailing pause, the sequencer issues one signature check (``tb_sigcheck``)
in the next slot, which is the last slot of the pass. Each active collar compares SIGNATURE with PREDICTION at the check's
compare stage and returns the result on ``fail_flag`` in that slot's compare
register, with ``fail_bits`` at 0. A mismatch sets the collar's STATUS
``fail`` and ``signature_fail``, its bit in ``FAIL_MAP`` and
``SEQ_STATUS.fail``, and the group's ``ctrl_fail`` at the end of the run. It
changes neither EXEC_STATUS nor DIAGNOSIS, which keep describing failing
reads. The reads of a prediction pass are operations the collar receives, so
they move the EXEC_STATUS element, operation and repeat fields.

For a pass of memory type with ``N`` words, and element ``e`` with ``R(e)``
repeats, ``P(e)`` pause slots per repeat, ``k(e)`` operations of which
``r(e)`` are reads, and gap ``g(e)``:

.. code-block:: text

   prediction pass slots = sum over e of R(e) * (P(e) + N * r(e))
   test pass slots       = sum over e of R(e) * (P(e) + N * (k(e) + g(e))) + 1

Transparent March C- on type A therefore takes 5N = 81,920 prediction slots
and 4 x 7N + N + 1 = 475,137 test slots.

Signature flow
~~~~~~~~~~~~~~

At ``run_start`` of a transparent run, every enabled collar clears SIGNATURE
and PREDICTION to 0, an invalid one included. At the ``pass_end`` of a prediction pass, each active
collar copies SIGNATURE into PREDICTION and clears SIGNATURE. The prediction
pass's ``pass_end`` does not set ``done``, ``pass`` or ``DONE_MAP``. The test
pass ends like an ordinary pass.

Program check
~~~~~~~~~~~~~

The base is taken again at every element's first read, so the contents end
as found only if every read expects the polarity that the previous write
left. Beside the existing rules of `Test validity`_, a transparent run is
invalid for every enabled collar when any of these holds.
The polarity starts at 0 (the contents as found), and every write sets it to
the write's polarity (element polarity XOR data value), in program order.

1. An element with operations begins with a write.
2. A read expects a polarity (element polarity XOR data value) other than the
   current one, whatever its compare bit.
3. An element with more than one repeat ends its operations at a polarity
   other than the one it began with.
4. The program ends at polarity 1.
5. The program holds a masked operation.
6. The program holds a diagnosis element (a pure pause with its diagnosis
   bit set counts, as in ``PROG_SUMMARY[3]``).
7. The program holds a search element (release 1.3), because its exact
   writes replace the contents.

Pure pause elements are allowed anywhere and do not change the polarity.
For example, ⇑(r0,w1) ⇑(r0,w0) falls under rule 2, ⇑(r0,w1) with two repeats
followed by ⇑(r1,w0) under rules 2 and 3, ⇑(r0,w1) alone under rule 4, and
March C- with its element 0 would fall under rule 1. Program 1 always falls under rule 6,
and program 3 under rules 1 and 7.

An invalid run writes nothing. Every enabled collar reads done and invalid,
its bit is set in ``INVALID_MAP`` and ``SEQ_STATUS.invalid`` is set, as for
any invalid test. ``PROG_SUMMARY.transparent_ok`` shows the outcome of rules 1
to 7 for the selected program (for program 0, its transparent form) and is
kept up to date as elements are written, so the check costs a few gates at
run start.

Run details
~~~~~~~~~~~

A transparent run does not log, does not feed the analysers and leaves their
pending results alone, ignores ``RUN_CFG`` apply-at-end and resume, and runs
no replay. It behaves as a run with ``RUN_CFG[7:5]`` at 0, so
``run_logging``, ``run_resume``, ``run_analysis`` and ``run_apply_end`` are
0. ``RUN_CFG.sequential`` chooses parallel or sequential passes as usual.

STATUS ``altered`` reads 1 while the contents of the collar may differ from
what it found: it is set when the collar takes a write of a transparent run,
and cleared when the collar's test pass ends, when a run starts with the
collar enabled, and by the STATUS clear.

An abort in cycle ``A`` follows `Abort`_. Operations already issued complete,
and the run ends in ``A + 5 + I + O`` with ``SEQ_STATUS.aborted``. A collar
whose test pass had taken a write keeps ``altered`` at 1, so software knows
that its contents are partly complemented. A collar aborted in its prediction
pass, or before its passes, keeps ``altered`` at 0, because nothing was
written. No aborted collar sets ``done``, and no signature check is made.

A ``rst_n`` or ``por_n`` in the middle of a transparent run returns every
collar to its functional port and clears every collar register, ``altered``
included, as in `Resets`_. The contents of the collars in test are then left
partly complemented, and software sees this as the reset itself (the run
never reports ``done``). A ``trst_n`` has no effect on the run.

ECC runs
--------

Types A, B and D store SECDED codewords. The SoC's encoder and decoder sit on
the functional side of the collar, so an ordinary run drives the stored bits
raw and tests every cell with the physical backgrounds. That stays the
default and the manufacturing test. An ECC run, selected by ``RUN_CFG.ecc``,
writes and expects codewords instead, grades every failing read as the SoC's
decoder would, and counts the outcome in each collar's ECC register.

ECC is a setting of the whole run, never of an element. A word written raw
and read through the code fails on a fault-free memory: raw all ones carries
check bits 8'hFF, where the code gives all-ones data the check bits 8'h00.

Code
~~~~

Every 72-bit slice of the word holds a (72,64) Hsiao codeword. Slice ``s``
occupies word bits ``72s + 71`` down to ``72s``. Its data bit ``i`` (0 to 63)
is word bit ``72s + i`` and its check bit ``j`` (0 to 7) is word bit
``72s + 64 + j``. Type A holds slices 0 and 1, and types B and D hold slice 0
only. Bit positions are logical, at the memory's data pins.

Each bit of a slice has an 8-bit column ``h``. Check bit ``j`` has the column
``1 << j``, and data bit ``i`` has the column in row ``i - i mod 8``, column
``i mod 8`` of this table (hexadecimal):

====== ==== ==== ==== ==== ==== ==== ==== ====
Bits   +0   +1   +2   +3   +4   +5   +6   +7
====== ==== ==== ==== ==== ==== ==== ==== ====
0-7    07   0B   13   23   43   83   0D   15
8-15   25   45   85   19   29   49   89   31
16-23  51   91   61   A1   C1   0E   16   26
24-31  46   86   1A   2A   4A   8A   32   52
32-39  92   62   A2   C2   1C   2C   4C   8C
40-47  34   54   94   64   A4   C4   38   58
48-55  98   68   A8   C8   70   B0   D0   E0
56-63  1F   3E   7C   F8   F1   E3   C7   8F
====== ==== ==== ==== ==== ==== ==== ==== ====

Data bits 0 to 55 take the 56 columns of weight 3, ordered by their set bit
positions read lowest first (bits 0, 1, 2, then 0, 1, 3, up to 5, 6, 7), and
data bits 56 to 63 take the eight rotations of 8'h1F. The 72 columns are distinct
and of odd weight. The syndrome of a slice ``v`` is the XOR of the columns of
its set bits, and the encoder sets the check bits so that a codeword's
syndrome is 0:

.. code-block:: text

   enc(d) = XOR of h[i] over the data bits i with d[i] = 1
   syndrome(v) = XOR of h[b] over the slice bits b with v[b] = 1

Every row of the table holds 26 ones, so enc(all ones) = 8'h00, and the
complement of the data keeps its check bits: enc(~d) = enc(d).

Run control and validity
~~~~~~~~~~~~~~~~~~~~~~~~

``RUN_CFG[9]`` ecc selects an ECC run. It applies to every program and
combines with every other ``RUN_CFG`` field, transparent included. It reaches
the collars as ``run_ecc`` on the test bus. Beside the rules of
`Test validity`_, an ECC run is invalid

5. for a collar of type C, E, F, G or H (H in release 1.3), which holds no
   codewords, and
6. for every enabled collar when an ordinary element of the program holds a
   masked operation (``PROG_SUMMARY[2]``).

In a parallel ECC run of group 0 the type C pass is therefore skipped, and
group 3 has no valid collar at all. A program with a search element leaves no
valid collar in an ECC run, by rules 5 and 7.

Encoded write and expected word
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In an ECC run that is not transparent, a write takes each slice's 64 data bits
from `Data generation`_ (the logical data bit of that position) and its 8
check bits from the encoder, ``enc`` of those 64 data bits. The generated
values of the check-bit positions are not used. A compare-enabled read
expects the same encoded word, so a fault-free memory reads back exactly what
it was written. For example, the solid background at polarity 1 writes all
ones to the data bits of a word without inverted cells and 8'h00 to its check
bits, and a checkerboard writes a codeword whose check bits follow from the
row and column of the address.

Error vector and classes
~~~~~~~~~~~~~~~~~~~~~~~~

A compare-enabled read gives the error vector ``e``, the read word XOR the
expected word, in the compare register as today. Because the expected word
is a codeword, the decoder's outcome for each slice follows from the number
of set bits of ``e`` in that slice:

===== ========= ==========================================================
Bits  Class     What the SoC's decoder does with the word
===== ========= ==========================================================
0     clean     nothing to do
1     corrected corrects the bit
2+    failing   reports an uncorrectable error, or mis-corrects three or
                more errors whose syndrome is a column
===== ========= ==========================================================

A read is failing if any slice fails, corrected if no slice fails and some
slice is corrected, and clean otherwise. Three errors in one slice are
failing whatever their syndrome, so the decoder's mis-correction of such a
word is never counted as corrected.

Fail lines
~~~~~~~~~~

The fail line keeps its meaning in an ECC run: ``fail_flag`` is high for a
read with any error bit and ``fail_bits`` is ``e``. The datalog, the issue
credits, the March syndromes and the analysers work from them exactly as in
a raw run, so a read with any error bit makes a record in a diagnosis
element and keeps its credit until the record is popped, whether it was
corrected or not. Records keep their format, because the failing bits
already give software and the reference model the syndrome and the class.
The analysers take ``e`` and so see every failing bit.

Beside it each collar returns ``fail_uncorrectable`` from its compare
register: high for a failing read of an ECC run, and equal to ``fail_flag``
in any other run. A signature check that fails raises both lines.
``fail_uncorrectable`` decides the outcome of the run:

* STATUS ``fail`` and ``pass``, ``FAIL_MAP``, ``SEQ_STATUS.fail`` and the
  group's ``ctrl_fail`` follow ``fail_uncorrectable``, so a run with corrected
  reads only passes.
* A read with ``fail_flag`` high and ``fail_uncorrectable`` low sets
  ``SEQ_STATUS.corrected`` and the collar's STATUS ``corrected``.
* EXEC_STATUS and DIAGNOSIS follow ``fail_flag`` as in a raw run, so they
  also describe the first corrected read.

Both lines are set on the edge that loads the compare register, so the fail
return keeps its cycle and every ECC element keeps the ``k * N + 6`` figure
of type A.

Syndrome capture and the ECC register
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On the edge after the compare register each ECC collar (types A, B and D)
registers the syndrome of every slice of ``e``, and the class of the read
travels with it. On the next edge, two after the compare register, a
corrected or failing read updates the collar's ECC register (ring register
7):

====== ============== ======================================================
Bits   Field          Meaning
====== ============== ======================================================
15:0   corrected      corrected reads, saturating at 65,535
31:16  failing        failing reads, saturating at 65,535
32     valid          an event was captured
33     slice          slice of the first event
41:34  syndrome       syndrome of that slice
43:42  class          1 corrected, 2 failing; 0 with valid at 0
44     latent         the first event is a latent error graded from the
                      contents (see below)
60:45  address        logical address of the first event, zero-extended
63:61                 reserved
====== ============== ======================================================

The first event is the first corrected or failing read after the register
was cleared. Its slice is the lowest slice whose class equals the read's
class, and its syndrome is that slice's. Later events only count. A ring
write to register 7 clears the whole register, whatever its data. It is also
cleared by rst_n and at ``run_start`` of an ECC run with the collar enabled,
and an ordinary run leaves it alone. Collars of types C, E, F and G read 0
in register 7 and ignore its writes. Writes are refused while the collar is
in test, as for STATUS. A clear and an event in the same cycle apply the
clear first and keep the event. A signature check is not a read, so a failing
one never counts here.

STATUS ``corrected`` and ``SEQ_STATUS.corrected`` are cleared with the other
status bits at the start of a run, and ``corrected`` by the STATUS clear.

Transparent ECC runs
~~~~~~~~~~~~~~~~~~~~

A transparent ECC run tests the memory in the field as any transparent run,
on contents that should be codewords. Writes and later reads use the base
XOR their polarity and pass no encoder, and compare-enabled reads are graded
from ``e`` as above. The signature check works as in any transparent run.

The first read of an address has no expected word, so the collar grades the
contents as found instead. The sequencer sets ``tb_grade`` on the first reads
of repeat 0 of the first element with reads, in the test pass, so each
address is graded once. For such a read the syndrome is taken from the base
(read word XOR its polarity, the word as found) and classed as the decoder
would class it: clean when it is 0, corrected when it equals one of the 72
columns, and failing otherwise. The capture follows the same two edges.

A nonzero syndrome there is a latent error in the functional contents, not a
failed compare. It counts in the ECC register and is captured as its first
event with ``latent`` set, and it changes neither fail line, STATUS, the maps
nor the outcome of the run. The base stays the raw word, so the contents are
left bit for bit as found.

Without grading, every r1 first read would be graded wrongly: the complement
of a codeword has the syndrome 8'hFF, which is neither 0 nor a column.

Ternary CAM
-----------

The ternary CAM came with release 1.3. Rows and values marked release 1.3 on
this page belong to it, and release 1.2 had none of them.

The network group identifies streams with two ternary CAMs (TCAMs) of type H,
collars 16 and 17 of group 2. An entry holds a 32-bit value word, a 32-bit
care word and a valid bit. A care bit of 0 lets its key bit match either
value. The read/write port reads and writes all 65 bits of an entry as one
word, and the search port compares a key with every entry at once.

Ordinary elements see an entry as a 65-bit word on the read/write port. March
C-, the diagnosis sequence, user programs, transparent runs, datalogs and
signatures therefore work on type H as on an SRAM without a bit mask, and they
test the stored cells with every physical background. Searches come only from
search elements.

Entry word
~~~~~~~~~~

===== ====== ==============================================================
Bits  Field  Meaning
===== ====== ==============================================================
31:0  value  bit ``k`` is compared with key bit ``k``
63:32 care   bit ``32 + k`` is the care bit of key bit ``k``: 1 the key bit
             must equal the value bit, 0 it matches either value
64    valid  the entry takes part in searches
===== ====== ==============================================================

Entry ``e`` matches key ``K`` when its valid bit is 1 and, for every ``k``, its
care bit ``k`` is 0 or its value bit ``k`` equals ``K[k]``. The entry number is
the logical address, which is also the physical row.

TCAM port
~~~~~~~~~

The search port takes ``search`` and ``key`` and returns three results. A
search sampled on edge ``E`` reaches the array on edge ``E + I`` and compares
the key with every entry as it stands after every write that reached the array
on an earlier edge. A write that reaches the array on the same edge is not
seen. The results are on the outputs from edge ``E + I + O`` until the next
search replaces them.

=========== =================================================================
Output      Value
=========== =================================================================
hit         at least one entry matches
multi_hit   two or more entries match
index       the lowest matching entry, 0 when no entry matches
=========== =================================================================

With the collar's pins driven from its input register in cycle 1, a search
result is valid in cycle ``2 + I + O``, as read data is. The two ports are
independent, so the functional side may access an entry and search in one
cycle, but a collar in test issues one operation a cycle on one of them. The
TCAM model flags the errors of `SRAM protocol`_ on the read/write port, and an
unknown ``search``, or an unknown key bit while ``search`` is 1.

TCAM collar
~~~~~~~~~~~

The TCAM collar muxes ``search`` and ``key`` between the functional side and
its test registers like its other pins. In test, a cycle without a search
drives ``search`` at 0 and holds the key. The three results go to the
functional outputs and to the comparator.

For a search the collar forms the outcome word from the results of cycle
``2 + I + O``, with hit in bit 0, multi-hit in bit 1 and the index in bits 9:2.
Its compare register holds the failing bits, which are the outcome word XOR
the expected outcome of `Search elements`_ in bits 9:0 and 0 above. When the
expected outcome is a miss the index is not compared and bits 9:2 are 0. The
fail line is high when any failing bit is set.

A search is a read wherever this page counts or reports reads. A failing
search sets the fail line, the maps and ``SEQ_STATUS.fail``, EXEC_STATUS and
DIAGNOSIS (whose address is the entry and whose ``low_bit`` and
``bit_count`` come from the failing bits), and in a diagnosis element it makes
a datalog record and a March syndrome bit. Searches take read indices, count
in the read count of ``PROG_SUMMARY``, and are loggable operations for the
issue credits. A compare-enabled search feeds its outcome word, as returned
and zero-extended to 65 bits, to the signature.

Search elements
~~~~~~~~~~~~~~~

An element with operations and ``ELEM_CFG.search`` set is a search element.
Its writes use the read/write port and its reads are searches, and the
``ELEM_OPS`` nibble keeps its bits with these meanings:

======== ========= ==========================================================
Notation Nibble    Operation
======== ========= ==========================================================
w0, w1   4'b0000,  exact write: value ``V``, care all ones, valid 1
         4'b0010
d0, d1   4'b1000,  don't-care write: value ``V``, care ``USER_MASK[31:0]``,
         4'b1010   valid 1
s0, s1   4'b0101,  hit search: expects a hit at the current entry
         4'b0111
n0, n1   4'b1101,  walking-key search: expects a miss
         4'b1111
======== ========= ==========================================================

``V`` is the value word, bits 31:0 of the data generator's word at the
operation's polarity (the element polarity XOR the data value). Under the
solid and column-stripe backgrounds it is all zeros at polarity 0 and all ones
at polarity 1, and under a user background it is bits 31:0 of ``USER_BG_A`` or
``USER_BG_B`` XOR the polarity. The write data of a search element replace
the generated care and valid bits.

At entry ``i`` the searches use these keys:

* A walking-key search uses ``V`` with bit ``i mod 32`` inverted.
* A hit search uses ``V``, unless the closest write before it in the element
  is a don't-care write. It then uses ``V ^ ~USER_MASK[31:0]``, which differs
  from the entry just written exactly on its don't-care bits.

============ ===== ====================================== =============
Search       Hit   Multi-hit                              Index
============ ===== ====================================== =============
hit          1     1 if ``later_match`` is set and        ``i``
                   ``i`` is not 255, otherwise 0
walking key  0     0                                      not compared
============ ===== ====================================== =============

A search without its compare bit is issued and compares nothing. The
``later_match`` bit is ignored outside search elements. A hit search is a
search with its masked bit at 0, with or without its compare bit, and rule 9
counts it either way. The closest write before a hit search is taken among
the element's earlier operations at the same entry, and a hit search with no
write before it uses ``V``. ``PROG_SUMMARY.search_ok`` reads 0 when the
program holds no search element, so March C- keeps the register's reset
value. ``PROG_SUMMARY``
keeps the masked operations of ordinary elements and of search elements in
separate bits, and rule 4 of `Test validity`_ takes only the former, because a
don't-care write and a walking-key search need no bit mask.

Array polarity and element forms
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A hit search at entry ``i`` returns index ``i`` only if entry ``i`` matches
and no entry below it does. The sequencer cannot see the array, so the program
summary tracks its polarity ``A`` as elements are written, as it tracks the
polarity of the transparent check. ``A`` starts at 0, and in program order it
takes the polarity of the last write of every element with a write, ordinary
or search, exact or don't-care. Under the solid background an ordinary w1
leaves exact all-ones entries of polarity 1, and an ordinary w0 leaves words
of all zeros, which are invalid.

Rule 9 of `Test validity`_ names two forms of an element with hit searches:

* Up form. The direction is up, every hit search comes before the element's
  first write and has polarity ``A``, and the element has at least one write,
  each of polarity ``~A``.
* Down form. The direction is down, operation 0 is a write, every hit search
  has polarity ``~A``, and so does every write before the last hit search.

In the up form the entries below ``i`` have been rewritten to ``~A`` and miss,
while entry ``i`` and those above it still hold ``A`` and match. In the down
form entry ``i`` and those above it have been written by the element, and the
entries below still hold ``A`` and miss. Either way the lowest match is ``i``.
The entries above ``i`` always match in the up form, and in the down form they
match when the element's last write has polarity ``~A``. ``later_match``
states this, and multi-hit is then expected at every entry but physical entry
255, in both directions. For example, with ``A = 0``, ⇑(s0,w1) and ⇓(w1,s1)
are valid. ⇓(s0,w1) is not, because the entries below still hold the pattern
it searches, and neither is ⇓(w1,s1) with ``A = 1``, nor ⇑(s0,w1) in stride
or complement mode or with two repeats. Under a checkerboard or row stripe
(rule 8) the value word alternates with the row, so an entry below ``i`` of the
other row parity, once rewritten, holds exactly the word searched at ``i`` and
matches first.

The forms make the index exact only if the entries below ``i``, which hold the
other polarity, miss the key. Invalid entries always miss, and an exact entry
misses a plain key of the other polarity. A don't-care entry, or a don't-care
key, misses the other polarity only where ``USER_MASK[31:0]`` has a one bit,
and matches it when the mask is 0. Don't-care writes therefore belong over
invalid entries, as in the TCAM sequence. Walking-key searches expect a miss
in any order and any repeat, and need every entry to be exact or invalid.

A search takes one issue slot, like a read. A search element of ``k``
operations on type H (I = 1, O = 1) therefore spans ``k * 256 + 5`` cycles from
its first issue to its last compare register, within ``k * N + 6`` and with no
idle cycle.

TCAM sequence
~~~~~~~~~~~~~

Program 3 is the TCAM sequence, 16 elements in normal mode. Every element uses
row-fast order, linear mode, the solid background, polarity 0 and one repeat,
and every read and search compares. Elements 0 to 5 are March C- over the
65-bit word on the read/write port, and elements 6 to 15 are search elements.
L marks ``later_match``, and A is the array polarity after the element. A pass
takes 7,168 slots (28 for each entry), and the program has 15 reads and
searches. Its ``PROG_SUMMARY`` reads 32'h000E_0F00. The only register it reads
is ``USER_MASK``.

======= ================ ============= ============= =========================== ===
Element Operations       ELEM_CFG      ELEM_OPS      Every entry after it        A
======= ================ ============= ============= =========================== ===
0       ⇑(w0)            32'h0000_0001 32'h0000_0000 all 65 bits 0, invalid      0
1       ⇑(r0,w1)         32'h0000_0002 32'h0000_0025 all ones, exact and valid   1
2       ⇑(r1,w0)         32'h0000_0002 32'h0000_0007 all 0                       0
3       ⇓(r0,w1)         32'h0000_0012 32'h0000_0025 all ones                    1
4       ⇓(r1,w0)         32'h0000_0012 32'h0000_0007 all 0                       0
5       ⇑(r0)            32'h0000_0001 32'h0000_0005 all 0                       0
6       ⇑(n0)            32'h0100_0001 32'h0000_000D all 0                       0
7       ⇓(d1,s1) L       32'h0300_0012 32'h0000_007A value all ones, care        1
                                                     ``USER_MASK[31:0]``
8       ⇑(s1,w0) L       32'h0300_0002 32'h0000_0007 exact, value 0              0
9       ⇑(n0)            32'h0100_0001 32'h0000_000D exact, value 0              0
10      ⇑(s0,w1) L       32'h0300_0002 32'h0000_0025 exact, value all ones       1
11      ⇑(n1)            32'h0100_0001 32'h0000_000F exact, value all ones       1
12      ⇓(w0,s0) L       32'h0300_0012 32'h0000_0050 exact, value 0              0
13      ⇓(w1,s1) L       32'h0300_0012 32'h0000_0072 exact, value all ones       1
14      ⇑(s1,w0) L       32'h0300_0002 32'h0000_0007 exact, value 0              0
15      ⇓(w1,s1,w0)      32'h0100_0013 32'h0000_0072 exact, value 0              0
======= ================ ============= ============= =========================== ===

The parts find these faults.

* Elements 0 to 5 test the 65 stored cells of every entry as March C- tests
  an SRAM word.
* Element 6 searches entries that are invalid and whose care words are 0, so
  each would match every key if it were valid. A valid cell stuck at 1 or a
  match line stuck at match makes a search hit.
* Element 7 writes don't-care entries over the invalid ones and searches each
  with the key ``USER_MASK[31:0]``, which differs from its value on every
  don't-care bit. A care cell that does not mask its comparator makes the
  entry miss. The element is exact for any mask, because the entries below are
  invalid, and at the mask's reset value 0 it covers every care cell.
* Elements 9 and 11 search exact arrays of value 0 and all ones with walking
  keys. Each search differs from every entry in one bit, so a comparator stuck
  at match in any entry hits. The 256 searches cover every bit of every entry
  eight times, with key bit 1 against a stored 0 in element 9 and key bit 0
  against a stored 1 in element 11.
* Elements 10, 12, 13 and 14 search every entry's full match, up and down and
  at both polarities, over exact entries. A comparator or match line stuck at
  mismatch moves the index up. Together with elements 7 and 8 they give every
  index in both directions, so each bit of the priority encoder's output is
  seen at 0 and at 1, and multi-hit is expected set at entries 0 to 254 and
  clear at 255.
* Element 15 writes each entry, searches it while it is the only match and
  writes it back to 0, so multi-hit is expected clear at every entry.

TCAM model
~~~~~~~~~~

The TCAM model injects the SRAM model's fault primitives on the 65 stored
cells of an entry through the scrambling table, and a search compares the
stored contents as the faults leave them. A search does not disturb the
cells, so read-destructive faults act on reads alone. Fault files and pin
logs name a TCAM by its bus position, 64 or 65, not by its weight number. It also injects these faults of the
search logic, and the reference model predicts every search outcome under
them.

============================================= ===============================
Fault                                         Effect on every search
============================================= ===============================
comparator of entry ``e``, bit ``k``, stuck   bit ``k`` of ``e`` never
at match                                      mismatches
comparator stuck at mismatch                  bit ``k`` of ``e`` mismatches
                                              whenever its care bit is 1
match line of entry ``e`` stuck at match      ``e`` matches, valid or not
match line stuck at mismatch                  ``e`` never matches
index bit ``b`` stuck at 0 or 1               ``index[b]`` reads that value
multi-hit stuck at 0 or 1                     ``multi_hit`` reads that value
============================================= ===============================

Register map
------------

The space is split into windows on address bits 15:12.

=============== ================================================
Window          Contents
=============== ================================================
0x0000          identification, scheduler, budget, weights, interrupt
0x1000-0x4FFF   sequencers 0 to 3 (base ``0x1000 * (g + 1)``)
0x5000          flash controller
0x6000          repair controller
0x7000-0xFFFF   unmapped
=============== ================================================

Every access is answered with done or error, one access at a time. An access
completes with an error and no effect when its address is unmapped (including
unlisted offsets inside a window), when its bits 1:0 are not zero, when it
writes a read-only register, or when it writes a locked register. Reads never
have side effects. Reserved bits read as 0 and are ignored on write, except in
``ELEM_CFG``, where a nonzero reserved bit is an error.

A register marked *locked* can only be written while the scheduler is idle
(``SCHED_STATUS.busy`` is 0). Locked registers are all of a controller's
program and configuration, the budget and the weights.

Global window
~~~~~~~~~~~~~

====== ============= ====== ============ =========================================
Offset Register      Access Reset        Fields
====== ============= ====== ============ =========================================
0x000  ID            RO     32'hC3B10102 [31:16] part number 16'hC3B1,
                                         [15:8] major 1, [7:0] minor 2;
                                         release 1.3 reads 32'hC3B10103,
                                         minor 3
0x004  SCHED_CTRL    RW     32'h00001F00 [0] start (W), [1] abort (W), [2] parallel,
                                         [12:8] request mask (sequencers 0 to 3,
                                         flash)
0x008  SCHED_STATUS  RO     0            see below
0x00C  BUDGET        RW     32'h0000FFFF [15:0] power budget; locked. A
                                         write below the weight of the held
                                         flash banks is refused (see `Held
                                         flash banks`_)
0x010  IRQ_STATUS    W1C    0            [0] done
0x014  IRQ_ENABLE    RW     0            [0] done
0x020  DEMAND0-4     RO     0            controller ``n`` at ``0x020 + 4n``
                                         (up to 0x030), [15:0] demand
                                         registered at the last start, 0
                                         for a controller that start
                                         did not request
0x100  WEIGHT0-16    RW     32'h01010101 word ``w`` at ``0x100 + 4w`` (up to
                                         0x140) holds the weights of
                                         instances ``4w`` to ``4w + 3``, byte
                                         ``k`` = instance ``4w + k``;
                                         instances 64 and 65 are flash banks 0
                                         and 1. The two upper bytes of
                                         WEIGHT16 read 0 and ignore writes in
                                         release 1.2, and hold the weights of
                                         the TCAMs, instances 66 and 67, in
                                         release 1.3; locked. A write that
                                         changes the byte of a held flash bank
                                         is refused
====== ============= ====== ============ =========================================

``SCHED_CTRL`` while the scheduler is busy accepts only a write with
``abort = 1`` and ``start = 0``, which aborts every running controller,
rejects every pending one and ignores the other bits. While idle, such a
write sets the other fields and aborts nothing. An abort before the
first launch decision rejects every requested controller (see `Launch
timing`_). Any other write while busy completes with an error. A write with
``start = 1`` while idle clears the previous result and starts the requested
controllers (see `Scheduler`_). Start and abort both set in one write is an
error. A start is also refused while the repair controller is busy.

``SCHED_STATUS``, which is also the TAP's STATUS word:

====== ============ ===========================================================
Bits   Field        Meaning
====== ============ ===========================================================
0      busy         a run is in progress
1      done         every requested controller is done or was rejected
2      fail         a controller failed, or any ``ctrl_error`` bit is set
3      error        any ``ctrl_error`` bit is set
4      repair_busy  the repair controller is busy
5      repair_load  mirrors ``REPAIR_STATUS.loaded``
12:8   ctrl_done    per controller, done in this run
20:16  ctrl_fail    per controller, a memory failed
28:24  ctrl_error   per controller: rejected (demand over budget), timed out
                    or aborted
====== ============ ===========================================================

``done``, ``fail``, ``error`` and the per-controller bits are cleared by the
next start and change together in one cycle at the end of a run, so a single
read never shows ``done`` without the ``fail`` that belongs to it.
``IRQ_STATUS.done`` is set in the cycle ``done`` rises.

Sequencer window
~~~~~~~~~~~~~~~~

Offsets within ``0x1000 * (g + 1)``. Fields narrower than the register are
right-aligned. Words of the user vectors hold bits ``32k+31:32k`` in word
``k``. Bits beyond the group's widest word read as 0 and ignore writes.

=========== ============= ====== ============ ==================================
Offset      Register      Access Reset        Fields
=========== ============= ====== ============ ==================================
0x000       SEQ_STATUS    RO     0            see below
0x004       RUN_CFG       RW     0            [1:0] program (0 March C-,
                                              1 diagnosis, 2 user, 3 TCAM
                                              sequence in release 1.3),
                                              [2] sequential, [3] log drop
                                              policy, [4] bitmap, [5] resume,
                                              [6] apply at end, [7] analyser
                                              enable, [8] transparent (see
                                              `Transparent runs`_), [9] ecc
                                              (see `ECC runs`_); locked
0x008       COLLAR_EN     RW     32'h0000FFFF [15:0] enabled collars; locked.
                                              In release 1.3 group 2 has
                                              [17:0], reset 32'h0003FFFF
0x00C       PROG_LENGTH   RW     1            [5:0] user elements, 1 to 32;
                                              locked
0x010       DONE_MAP      RO     0            [15:0] collars done ([17:0] in
                                              group 2 in release 1.3, as for
                                              every collar map)
0x014       FAIL_MAP      RO     0            [15:0] collars failed
0x018       INVALID_MAP   RO     0            [15:0] collars invalid
0x020       CYCLE_LO      RO     0            test cycle [31:0]
0x024       CYCLE_HI      RO     0            test cycle [33:32]
0x028       PROG_SUMMARY  RO     see below    summary of the selected program
0x040       PAUSE0        RW     0            [23:0] pause cycles; locked
0x044       PAUSE1        RW     0            as PAUSE0
0x048       PAUSE2        RW     0            as PAUSE0
0x080       RING_CTRL     RW     0            see `Ring window`_
0x084       RING_DATA_LO  RW     0            ring data [31:0]
0x088       RING_DATA_HI  RW     0            ring data [63:32]
0x100-0x110 USER_BG_A     RW     0            user background A, 5 words; locked
0x120-0x130 USER_BG_B     RW     0            user background B; locked
0x140-0x150 USER_MASK     RW     0            user bit mask; locked
0x400-0x4FC ELEM_CFG,     RW     0            user program, see `Microcode`_;
            ELEM_OPS                           locked
0x800-0x9FF datalog       RW     0            see `Diagnosis capture`_
0xA00-0xAFF syndromes     RW     0            see `Diagnosis capture`_
=========== ============= ====== ============ ==================================

A ``PROG_LENGTH`` write of 0 or above 32 completes with an error, and so does
a ``RUN_CFG`` write with program 3 in release 1.2. In release 1.3 program 3 is
accepted in every group, and on a collar of a type other than H its search
elements make the test invalid (rule 7).

The window answers every access two cycles after its request. A write takes
effect in the cycle of its answer. The access checks (the lock, the ring's
busy flag, the sequencer's own run) and a read see the state of the cycle
after the request.

``SEQ_STATUS``:

====== ============ ===========================================================
Bits   Field        Meaning
====== ============ ===========================================================
0      busy         the sequencer is running
1      done         the last run ended
2      fail         a compare failed on an enabled, valid collar
3      aborted      the last run was aborted
4      invalid      at least one enabled collar was invalid
5      truncated    the selected program has more than 64 reads
6      log_overflow mirrors ``DLOG_STATUS[10]``
7      syn_overflow mirrors ``SYN_STATUS[8]``
8      stalled      issue is held for a datalog credit
9      corrected    an ECC run corrected a read (see `Fail lines`_)
19:16  collar       collar of the current or last pass (sequential runs),
                    bits 3:0
22:20  type         memory type of the current or last pass
23     collar_high  bit 4 of the collar index (release 1.3)
====== ============ ===========================================================

``done``, ``fail``, ``aborted``, ``invalid``, ``corrected`` and the three maps are cleared at
the start of a run. An enabled collar that is invalid reads done from the
start of the run. ``FAIL_MAP`` records exactly the collars whose own compare
failed, also in a parallel run. ``CYCLE_LO`` and ``CYCLE_HI`` show the test cycle of the
current pass while running, and the count of slots of the last pass after it.

Every pass, including both passes of a transparent run, replaces the
``SEQ_STATUS`` collar and type of the previous pass in its cycle ``B + 1`` of
`Pass timing`_, and the cycle count in its cycle ``B + 2``. An abort that
reaches the sequencer in cycle ``a`` keeps every earlier value that was due to
change after ``a``. A failing read or signature check shows in ``FAIL_MAP``
and ``SEQ_STATUS.fail``, and a corrected read in ``SEQ_STATUS.corrected``,
from cycle ``5 + I + O`` of its slot, the cycle after its fail return
register.

``PROG_SUMMARY`` follows the selected program: [0] column-fast used, [1]
bank-fast used, [2] masked operation used in an ordinary element, [3]
diagnosis element present, [7:4] largest stride exponent used in stride mode,
[15:8] compare-enabled read count saturated at 255, [16] transparent_ok, the
program passes the check of `Program check`_ (for March C-, its transparent
form). Release 1.3 adds [17] search element present, [18] masked operation
used in a search element, and [19] search_ok, every search element meets
rules 8 and 9 of `Test validity`_ for the array polarity of `Array polarity
and element forms`_. The reset value is that of March C-: 32'h0001_0500.

Ring window
~~~~~~~~~~~

A ring access reads or writes one register of one collar through the
sequencer's ring master. It is started by a register write and polled,
because it takes about a hundred cycles.

``RING_CTRL``:

====== =========== ==============================================================
Bits   Field       Meaning
====== =========== ==============================================================
3:0    collar      collar index, bits 3:0
6:4    register    1 STATUS, 2 EXEC_STATUS, 3 DIAGNOSIS, 4 SIGNATURE, 5 RESOURCE,
                   6 PREDICTION, 7 ECC
7      collar_high bit 4 of the collar index (release 1.3)
8      write       1 write ``RING_DATA`` to the register, 0 read it
9      start       write 1 to start; reads 0
16     busy        RO, an access is in progress
17     error       RO, the last start was refused or its write was dropped
====== =========== ==============================================================

A write to ``RING_CTRL``, ``RING_DATA_LO`` or ``RING_DATA_HI`` while busy
completes with an error. A start with register 0 completes with an error,
leaves ``RING_CTRL.error`` alone and moves nothing on the ring. So does a start
that writes EXEC_STATUS, DIAGNOSIS or PREDICTION, which are read only, or one
that names a collar the group does not have (see `Groups of fewer collars`_).
Reads are allowed at any time. When the access ends, busy
falls and, for a read, ``RING_DATA`` holds the register right-aligned. A write
leaves ``RING_DATA`` unchanged. The next accepted start clears
``RING_CTRL.error``.

A start that would write STATUS, SIGNATURE, RESOURCE or ECC is refused while its
collar is in test (its ``collar_test`` bit is set), and while the sequencer
runs with the collar enabled in ``COLLAR_EN``. In a resume run the collar in
test is the one named in ``RESUME_CFG``, whether or not ``COLLAR_EN`` has it.
A RESOURCE write is also refused while the repair controller is busy. A
refused start completes with an error, sets ``RING_CTRL.error`` and moves
nothing on the ring.

Every accepted write either lands or ends with ``RING_CTRL.error`` set. The
register changes only at the update, at the end of the access, and a run or
a fuse transfer can start while the access shifts. The write is then dropped,
and the error bit is set as busy falls, in two cases:

* The collar is in test in the update cycle, so it refuses the update.
* A RESOURCE write finds the repair controller busy in the cycle before its
  update. The master then sends no update.

For example, a RESOURCE write of collar 4 started just before a run of collar 4
reaches its update about a hundred cycles into the run, and ends with the
error bit set and the repair register as it was.

Collar registers
----------------

Every collar has the same register set, reached through the ring window. A
rst_n clears them, except RESOURCE's repair fields, which follow the repair
register.

A collar is in test (``mem_test`` high, one cycle after the sequencer raises
its ``collar_test`` bit) for its whole run, including the passes of other
collars, and an invalid collar stays functional. In a cycle without an
operation for the collar, ``me`` and ``we`` are 0 and the address and data
pins hold their last values. A two-port collar drives ``addr`` and ``waddr``
from one address register in test.

STATUS ``fail`` and ``signature_fail``, the EXEC_STATUS fail fields, the
DIAGNOSIS element, operation, repeat and address, and SIGNATURE change on the
clock edge that loads the compare register. ``altered`` is set on the edge
that loads the input register with a write. DIAGNOSIS ``low_bit`` and ``bit_count`` follow two cycles
later. A STATUS clear and an event in the same cycle apply the clear first and
keep the event.

STATUS (16 bits)
~~~~~~~~~~~~~~~~

===== ============== ======= ===================================================
Bits  Field          Access  Meaning
===== ============== ======= ===================================================
0     done           RO      the collar's pass completed, or it was invalid
1     pass           RO      done, not invalid and no compare or signature
                             check failed
2     fail           RO      a compare or a signature check failed in this run
3     invalid        RO      the test was invalid for this collar
5:4   repair         RO      0 none, 1 result pending, 2 applied, 3 unrepairable
6     clear          W       write 1 to clear bits 3:0, 9:7, EXEC_STATUS and
                             DIAGNOSIS
7     signature_fail RO      the signature check of a transparent run failed
8     altered        RO      the contents may differ from those found by a
                             transparent run (see `Run details`_)
9     corrected      RO      an ECC run corrected a read (see `Fail lines`_)
15:10                        reserved
===== ============== ======= ===================================================

Bits 3:0, 9:7, EXEC_STATUS and DIAGNOSIS are cleared when a run starts with
the collar enabled. In a resume run only the resume collar counts as enabled.
``fail`` is set at the compare register of the first failing read or of a
failing signature check (in an ECC run, of the first read or check with
``fail_uncorrectable``), and ``done`` and ``pass`` at the end of the collar's
pass (the test pass in a transparent run).

EXEC_STATUS (64 bits, read only)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====== =============== ========================================================
Bits   Field           Meaning
====== =============== ========================================================
4:0    element         element of the last operation the collar received
7:5    operation       its operation index
11:8   repeat          its repeat index
16:12  fail_element    element of the first failing read
19:17  fail_operation  operation of the first failing read
20     fail_valid      a read failed
21     skipped         every element was skipped (invalid test)
53:22  element_fail    bit ``e`` set when a read of element ``e`` failed
63:54                  reserved
====== =============== ========================================================

DIAGNOSIS (64 bits, read only)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first failing read of the run.

====== ============ ===========================================================
Bits   Field        Meaning
====== ============ ===========================================================
0      valid        a read failed
5:1    element
8:6    operation
12:9   repeat
28:13  address      logical address, zero-extended
36:29  low_bit      lowest failing bit index
44:37  bit_count    number of failing bits
63:45               reserved
====== ============ ===========================================================

SIGNATURE (32 bits)
~~~~~~~~~~~~~~~~~~~

A 32-bit CRC over the whole read word, with no fold. In an ordinary run every
compare-enabled read feeds it, and in a transparent run every read, as
`Prediction and test passes`_ gives. A word ``d`` of the collar's width ``DW``
enters in one cycle as ``DW`` steps of the serial CRC, from bit ``DW - 1``
down to bit 0:

.. code-block:: text

   for i = DW-1 downto 0:
     feedback  = signature[31] ^ d[i]
     signature = {signature[30:0], 1'b0} ^ (feedback ? 32'h04C1_1DB7 : 0)

This is the CRC-32 polynomial of IEEE 802.3, x^32 + x^26 + x^23 + x^22 +
x^16 + x^12 + x^11 + x^10 + x^8 + x^7 + x^5 + x^4 + x^2 + x + 1, with no
reflection, inversion or final XOR. An error ``e`` in one word changes the
signature by ``e(x) * x^32 mod p(x)``, and later words only multiply that
difference by the invertible ``x^DW``. Such an error goes unseen only when
``p(x)`` divides ``e(x)``, and for words of up to 144 bits no ``e(x)`` of
one, two or three terms is divisible, so every error of up to three bits
within one word changes the signature for good.

A write seeds the signature. An ordinary run does not reset it, and rst_n
sets it to 0, so software seeds it before an ordinary run whose signature it
checks. A transparent run clears it at its start.

PREDICTION (32 bits, read only)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The signature of the last completed prediction pass, copied at its
``pass_end``. It is cleared at ``run_start`` of a transparent run with the
collar enabled and by rst_n, and an ordinary run leaves it alone.

ECC (64 bits)
~~~~~~~~~~~~~

Counts and the first event of ECC runs, in the fields of `Syndrome capture
and the ECC register`_. A write clears it. Types C, E, F and G read 0.

RESOURCE (64 bits)
~~~~~~~~~~~~~~~~~~

====== ============= ======= ==================================================
Bits   Field         Access  Meaning
====== ============= ======= ==================================================
2:0    type          RO      memory type, 0 A to 6 G, and 7 H in release 1.3
3      two_port      RO
4      bit_mask      RO
5      repairable    RO
7:6    bank_bits     RO      log2 of the banks
11:8   row_bits      RO      log2 of the rows
13:12  column_bits   RO      log2 of the column mux
15:14                        reserved
57:16  repair        RW      the 42-bit repair bundle; a write loads soft
                             repair (repairable collars only)
63:58                        reserved
====== ============= ======= ==================================================

A RESOURCE write is refused while the repair controller is busy, as for any
write refused by the ring window, and is dropped at its update if a LOAD or
STORE has started in the meantime (see `Ring window`_).

TAP
---

The TAP follows IEEE 1149.1 without a boundary-scan register. ``trst_n`` forces
Test-Logic-Reset asynchronously, and so do five TCKs with TMS high. TDI is
sampled on the rising edge of TCK and TDO changes on the falling edge, least
significant bit first.

The controller follows TMS from the first rising TCK after ``trst_n`` rises,
although the rest of the TCK side leaves its reset two TCKs later. TMS must be
held high while ``trst_n`` rises, as 1149.1 recommends, so a release close to a
TCK edge leaves the TAP in Test-Logic-Reset either way. A debugger can then
scan at once, for example TMS 0 on the first TCK to reach Run-Test/Idle.

===== =========== ========== ==================================================
IR    Instruction DR length  Data register
===== =========== ========== ==================================================
0001  IDCODE      32         32'h1C3B_1001; selected in Test-Logic-Reset
1000  REG_ACCESS  49         register access, below
1001  STATUS      32         snapshot of ``SCHED_STATUS``
1111  BYPASS      1          captures 0; every other code selects it too
===== =========== ========== ==================================================

The IR is 4 bits long and Capture-IR loads 4'b0101.

REG_ACCESS
~~~~~~~~~~

============ ===================== =========================================
Bits         Shifted in            Loaded at Capture-DR
============ ===================== =========================================
0            write                 busy
1            address[0]            done
2            address[1]            error
16:3         address[15:2]         0
48:17        write data            read data
============ ===================== =========================================

``busy`` is 1 while an access is pending or in flight. ``done`` is 1 when the
latest issued access has completed, and ``error`` and the read data are then
its result (the read data of a write is 0). With ``busy`` at 1, ``done`` is 0
and the error and data of the access before are shown. Both are 0 after a TAP
reset until an access completes.

An access is made by the Update-DR of a REG_ACCESS scan whose Capture-DR
reported ``busy = 0``. The access is held pending until the TAP next enters
Run-Test/Idle, Capture-DR or Capture-IR, and is then handed to the ``clk``
domain. If the TAP reaches Test-Logic-Reset first, the access is discarded.
This way a five-TCK reset in mid-shift, which passes through Update-DR, issues
nothing.

A scan whose capture reported busy has no effect, so software scans the same
command again until a capture shows ``busy = 0``. Each scan that captures
``busy = 0`` issues its own command and returns the result of the command
before it, so the result of the last command is collected with one more scan,
usually a read. A scan
immediately after another on the shortest path (Update-DR, Select-DR-Scan,
Capture-DR) always sees busy. A debugger that waits 8 TCKs in Run-Test/Idle
after each access sees the result at the next capture (this holds with ``clk``
at least four times faster than TCK).

STATUS
~~~~~~

Capture-DR loads the latest snapshot of ``SCHED_STATUS``. The snapshot is
taken in one ``clk`` cycle and crosses to TCK under a handshake, so it never
mixes two cycles. It is refreshed continuously and is at most about 12 TCKs
old.

APB
---

The APB slave takes one transfer at a time. It inserts wait states until the
register access completes, then drives ``pready`` high for one cycle with
``pslverr`` for an error and ``prdata`` for a read.

* A write with ``pstrb`` other than 4'b1111 completes with ``pslverr`` and no
  effect.
* While ``rst_n`` is asserted, every transfer completes with ``pready`` and
  ``pslverr`` high and no effect. Both leave flops that take the retimed reset
  (see `Resets`_), so they change only after a rising edge of ``clk``. A
  transfer can still complete normally at F + 1, and from F + 2 on every
  transfer completes with ``pslverr``, where F is the first rising edge after
  ``rst_n`` falls.
* An access phase (``psel`` and ``penable``) seen without its setup phase
  completes with ``pslverr`` and no effect. This includes the access phase of
  a transfer whose setup phase came before a reset.

When the TAP and APB request in the same cycle, the TAP goes first. After one
master is served a waiting master goes next, so neither can starve the other.
Each access completes atomically, so two writes to one register leave the
later one. A register window that does not answer within 64 cycles completes
the access with an error.

Scheduler
---------

The scheduler starts the controllers named in ``SCHED_CTRL.request`` and
gathers their results. The five controllers are the four sequencers
(controllers 0 to 3) and the flash controller (controller 4).

Demand. When the scheduler starts, every requested controller's demand is
computed from the weights and registered. It holds until the controller is
done.

* A sequencer running in parallel mode demands the largest, over its memory
  types, of the sum of the weights of its enabled collars of that type.
* A sequencer running sequentially demands the largest weight of its enabled
  collars.
* The flash controller demands the sum of the weights of the banks that are
  enabled or held when the banks run in parallel. In series it demands the
  larger weight of the enabled banks, or that sum when a bank is held (see
  `Held flash banks`_).

Series mode runs the requested controllers one at a time in index order.
Parallel mode launches at most one controller a cycle: the lowest-index
pending one whose demand fits beside the running ones, so a controller that
waits does not block those behind it. A controller whose demand exceeds the
whole budget is not started. It is rejected, which sets its ``ctrl_error``
bit. The demand of the running controllers and the weight of the held flash
banks never exceed ``BUDGET`` together, because the budget, the weights and
every controller's configuration are locked while the scheduler is busy, and
a write between runs cannot take the budget below the held weight.

The run ends when every requested controller is done or rejected. Then
``done`` rises, ``fail`` is set if any controller failed or has its
``ctrl_error`` bit, and ``irq`` follows ``IRQ_STATUS``. A rejected, aborted or
timed-out controller therefore never lets the chip read as passing. An abort
stops every running controller and rejects the pending ones.

A rejected controller is never started, so it shows no pin activity and only
its ``ctrl_error`` bit is set. Its ``ctrl_done`` and ``ctrl_fail`` bits stay 0.
A controller that was started sets ``ctrl_done`` when it ends, also when it
was aborted or timed out.

The weights stand for the test power of the memories being exercised, and
``mem_test`` is not a measure of it, because a collar stays in test for its
whole run, through the passes of other types and collars. For the budget an
SRAM draws its weight from its first operation in test to its last one in the
run, and a flash bank while its ``fl_test`` is high. The sum of these weights
never exceeds ``BUDGET`` in any cycle. For example, group 0 in a parallel run
of collars 0 and 8 demands the larger of the two weights, and the two collars
are exercised in different passes although both have ``mem_test`` high
throughout.

Launch timing
~~~~~~~~~~~~~

The cycles below are counted at the scheduler's register port and controller
port. Cycle W is the cycle in which the register port carries the accepted
start write (``s_reg_valid``). Through APB, with the arbiter idle and no TAP
request, W is two cycles after the APB setup phase P, and ``pready`` of the
start write is high in W + 3. ``bist_busy`` rises in W + 1 whichever master
wrote the start, so a model can take W from the pins as the cycle before
``bist_busy`` rises.

============ =================================================================
Cycle        Step
============ =================================================================
W            start write at the register port
W + 1        ``bist_busy`` high. The per-type weight sums and the largest
             weights are formed from ``COLLAR_EN``, the sequential flags, the
             bank enables, the held flash banks (``fl_test`` in W) and the
             weights
W + 2        every requested controller's demand is registered
             (``DEMAND0-4``). A controller whose demand is over ``BUDGET``
             is rejected in this cycle
W + 3        first launch decision
W + 4        ``ctrl_start`` of the first controller launched
============ =================================================================

Launches follow these rules.

1. From W + 3 on the scheduler makes one launch decision a cycle and
   launches at most one controller in it. A controller launched by the
   decision in cycle t sees ``ctrl_start`` in cycle S = t + 1.
2. A launched controller holds its demand from its launch decision up to
   cycle D + 1, where D is the cycle of its ``ctrl_done``. Its demand is free
   for the decision in D + 2, so a launch that its end makes room for has
   S = D + 3 at the earliest.
3. In parallel mode each decision launches the lowest-index pending
   controller whose demand fits into ``BUDGET`` less the demand held in that
   cycle and the weight of the held flash banks charged in it (see `Held
   flash banks`_ for the flash controller's own fit). A controller that does
   not fit stays pending, and the ones behind it are still considered.
4. In series mode a decision launches the lowest-index pending controller
   when no controller holds demand and it fits beside the held flash banks.
   Each controller after the first therefore starts in D + 3 of the one
   before it, or later when it waits for the release of a held bank.
5. Rejected controllers leave the pending set in W + 2. They take no
   decision cycle in either mode, and the other controllers launch as if
   the rejected ones had not been requested.
6. The run ends when no controller is pending and none holds demand.
   ``SCHED_STATUS.done``, ``bist_done`` and ``IRQ_STATUS.done`` rise and
   ``bist_busy`` falls in cycle D + 2 of the last controller to end, or in
   W + 4 when every requested controller was rejected.

A launched controller shows its start at the pins as follows.

* A sequencer's first pass has slot 0 at the memory pins in S + 5 (issued in
  S + 4, see `Pass timing`_). That is its first operation unless the program
  begins with pause slots. A sequencer launched by the first decision
  therefore shows slot 0 in W + 9.
* The flash controller's cycle S is cycle 0 of the flash `Timing rules`_, so
  ``fl_test`` of a bank that starts at once rises in S + 2.

A controller's end D follows from its pins.

* A sequencer whose run ends normally raises ``ctrl_done`` in its last
  ``pass_end`` cycle, D = L + 4 + I + O. L is the cycle in which the last slot
  of the last pass is at the memory pins (a trailing pause slot counts as if
  an operation were there), and I and O are the stages of that pass's memory
  type. In a run with analysis (``RUN_CFG[7]``) ``ctrl_done`` also waits
  until the analysers of the collars whose passes ended in this run have
  finished their walks (see `Analyser timing and corner cases`_). A walk left
  running by an earlier, aborted run never delays it. A sequencer with no
  pass to run has D = S + 2, whatever the analysers are doing.
* An aborted sequencer has D = a + 5 + I + O, where a is the cycle in which
  it sees ``ctrl_abort``, as the sequencer's abort rule under `Test pipeline
  and issue schedule`_ gives. I + O is the largest over every memory type of
  the group, whichever collars are enabled: 3 for groups 0 and 1, 1 for
  group 2 (2 in release 1.3, from type H) and 5 for group 3.
* The flash controller's D is the cycle in which its last enabled bank ends.
  A bank that is released ends in its release cycle, the first cycle in which
  its ``fl_test`` is low again. A bank that times out ends in cycle
  k0 + T + 1 of the flash `Timing rules`_ (k0 the first busy sample of the
  wait that timed out, T = ``FL_BUSY_TIMEOUT``), although its ``fl_test``
  stays high after that and the bank is held. With no bank enabled, or on a
  CONFIG_ERROR, D = S + 1.

An abort is accepted in cycle A, the cycle in which the register port carries
the abort write. The scheduler's register port takes an abort from W + 2 on.
In the block every access comes through the register arbiter, which serves
one access at a time and can present the next one in W + 3 at the earliest,
so A is at least W + 3. That needs a request from the other master waiting
behind the start write (a TAP access behind an APB start, for example).
Through APB alone an abort whose setup phase directly follows the start
write's access phase (P + 6) arrives at A = W + 6, and one set up n cycles
later at A = W + 6 + n.

* With A = W + 2 every requested controller is rejected and nothing starts.
  The demands are still registered. Only a master wired straight to the
  scheduler's port, as in its unit testbench, can abort in W + 2.
* With A at W + 3 or later, no launch decision is made in A or after it.
  Every controller with S at or before A and D after A sees ``ctrl_abort`` in
  A + 1, so a controller launched by the decision in A - 1 sees its start and
  its abort in consecutive cycles. A controller with D at or before A ended
  on its own and is not aborted. Every controller still pending in A is
  rejected.
* A controller that sees its abort in S + 1 follows its own abort rules from
  there. For the flash controller that is cycle 1 of its run. Each bank it
  starts still has ``fl_test`` rise in S + 2, issues no action, and is
  released after its first busy wait, at j + 3 with j the first cycle at or
  after S + 2 with ``fl_busy`` low.
* The run ends in cycle max(A, D) + 2, with D the last ``ctrl_done`` of a
  started controller (A + 2 when none was started).

Example in parallel mode, with ``BUDGET`` 16 and demands of 8, 6, 20, 4 and
2 for controllers 0 to 4. The start write reaches the register port in cycle
100, and controller 1 ends in cycle 300.

======= ======================================================================
Cycle   Event
======= ======================================================================
100     start write (W)
101     ``bist_busy`` rises
102     demands registered. Controller 2 (20) is over the budget and rejected
103     decision: controller 0 (8 held of 16)
104     ``ctrl_start`` 0. Decision: controller 1 (14 held)
105     ``ctrl_start`` 1. Decision: controller 3 (18) does not fit,
        controller 4 (16) does
106     ``ctrl_start`` 4. Controller 3 stays pending
108     flash ``fl_test`` rises (S + 2)
109     sequencer 0 slot 0 at the pins (S + 5)
110     sequencer 1 slot 0 at the pins
300     ``ctrl_done`` of controller 1 (D), its demand held through 301
302     decision: controller 3 (14 held)
303     ``ctrl_start`` 3
308     sequencer 3 slot 0 at the pins
======= ======================================================================

If controllers 4, 0 and 3 then end in cycles 400, 500 and 600, ``bist_done``
rises in 602 with ``ctrl_error`` set for controller 2 only. In series mode
the same run starts controller 0 in 104, controller 1 in D + 3 of controller
0, then controller 3 in D + 3 of controller 1, because controller 2 was
rejected in 102, and controller 4 in D + 3 of controller 3.

An abort written through APB behind a start in parallel mode, with every
controller fitting, so that the starts fall in W + 4 to W + 8:

============================ ======= ============== =========== ==========
Abort setup phase            A       Started        Aborted     Rejected
============================ ======= ============== =========== ==========
P + 6 (back to back)         W + 6   0, 1, 2        0, 1, 2     3, 4
P + 7                        W + 7   0 to 3         0 to 3      4
P + 8                        W + 8   0 to 4         0 to 4      none
P + 9, P + 10                W + 9,  0 to 4         0 to 4      none
                             W + 10
============================ ======= ============== =========== ==========

The aborted controllers see ``ctrl_abort`` in A + 1. In series mode each of
these aborts stops controller 0, started in W + 4, and rejects controllers 1
to 4. An abort on the register port in W + 2 rejects all five.

Held flash banks
~~~~~~~~~~~~~~~~

A flash bank is held when its ``fl_test`` is high and the flash controller's
demand does not cover it. In a run that is up to the flash controller's
launch decision and from the decision in D + 2 of its ``ctrl_done`` on, or the
whole run when the flash controller is not launched. Between runs every bank
with ``fl_test`` high is held. A bank gets there by timing out, because it
keeps ``fl_test`` high until it sees ``fl_busy`` low (see the flash `Timing
rules`_), and it can stay held long after its run and into the next one. It
still draws test power, so the scheduler charges its weight (``WEIGHT16`` byte
0 for bank 0, byte 1 for bank 1) against ``BUDGET`` at every launch decision,
like the demand of a running controller.

Counted at the pins, bank b is charged in the decision of cycle t when
``fl_test[b]`` is high in cycle t - 2, except in the decisions from L + 1 to
D + 1, where L is the flash controller's launch decision and D its
``ctrl_done``. With R the release cycle, the first cycle in which the bank's
``fl_test`` is low again, its weight counts up to the decision in R + 1 and is
free for the decision in R + 2, so a launch that the release makes room for
has S = R + 3 at the earliest. This is rule 2 of `Launch timing`_ with R in
place of D. A bank whose ``fl_test`` is still high in D of the flash
controller's ``ctrl_done`` is charged again from the decision in D + 2. A
bank released in D + 1 is therefore charged in the decision in D + 2 only.

The flash controller's demand, registered in W + 2, covers every bank that
can be in test during its run. For this a bank is held when its ``fl_test``
is high in W.

* In a parallel run ``DEMAND4`` is the sum of the weights of the banks that
  are enabled or held.
* In a series run with no bank held it is the larger weight of the enabled
  banks, because bank 1 takes over in the cycle in which bank 0 lets go.
* In a series run with a bank held it is the sum of the weights of the banks
  that are enabled or held, because a held bank stays in test while the
  other one runs.

The fit in a launch decision is checked as follows.

* A sequencer fits when its demand is at most ``BUDGET`` less the demand held
  in that cycle and the weight of the banks charged in it.
* The flash controller fits when ``DEMAND4`` is at most ``BUDGET`` less the
  demand held by the other controllers. Its demand already contains the held
  banks, so its own fit leaves out the banks charged in that decision. From
  the decision after its launch up to D + 1 they are not charged at all.

Only a demand over ``BUDGET`` itself is rejected in W + 2. A controller whose
demand fits ``BUDGET`` but not beside the held weight stays pending until the
release, under rule 3 in parallel mode and rule 4 in series mode. A bank that
never sees ``fl_busy`` low keeps such a controller pending until an abort
rejects it. The run does not wait for a held bank, so it ends by rule 6 and
the bank stays held into the next run.

Between runs the register port keeps ``BUDGET`` at or above the held weight.
A write to ``BUDGET`` of a value below the sum of the held banks' weights,
and a write to ``WEIGHT16`` that changes byte 0 while bank 0 is held or byte 1
while bank 1 is held, completes with an error and no effect. The write is
judged on ``fl_test`` in V - 1, where V is the cycle in which the register
port carries it (P + 2 through APB, as for W). ``fl_test`` never rises
between runs, so the judgement stays valid until the next start. A
``WEIGHT16`` write that leaves the held banks' bytes as they are may change
the other bytes. While the scheduler is busy both registers are locked
anyway.

Example, with bank 0 still held after a timeout in the previous run,
``WEIGHT16`` byte 0 = 10, every other weight 1 and ``BUDGET`` = 12, which the
write accepted because 12 is not below 10 (a write of 9 would have been
refused). Controller 3 alone in parallel mode has demand 8.

======= ======================================================================
Cycle   Event
======= ======================================================================
100     start write (W)
102     ``DEMAND3`` = 8 registered, within ``BUDGET``, so not rejected
103     decision: 8 does not fit beside the held 10, controller 3 pending
500     bank 0 sees ``fl_busy`` low
503     ``fl_test[0]`` low (R)
504     last decision that charges bank 0
505     decision: controller 3 (8 of 12)
506     ``ctrl_start`` 3 (S = R + 3)
511     sequencer 3 slot 0 at the pins
======= ======================================================================

If the same start also requests the flash controller with bank 1 enabled,
``DEMAND4`` is 11 (banks 0 and 1). The decision in 103 finds that controller
3 does not fit and that the flash controller does (11 of 12), and launches
it. Controller 3 is then launched by the decision in D + 2 of the flash
controller's ``ctrl_done`` or in R + 2 of bank 0, whichever is later.

Resets
------

Each reset input passes through a reset synchronizer (asynchronous assertion,
synchronous release), and every flop uses its synchronized reset
synchronously. The TAP's state and instruction registers are the exception:
they are reset and released by ``trst_n`` itself, without the synchronizer, as
1149.1 requires.

The synchronized reset falls between clock edges, so at the edge where it is
first seen some flops may see it and others not. That is harmless for a flop it
clears, because the reset holds it at the next edge. It is not harmless where
it decides a load of state that ``rst_n`` does not clear. The warm reset
synchronizer therefore has a second output, the retimed reset, taken from its
first stage through one more flop without an asynchronous reset. Let F be the
first rising edge of ``clk`` after ``rst_n`` falls. The synchronized reset is
low at F, and the retimed reset falls at F, so flops see it low from F + 1.
Both rise at the same edge when the reset ends. The register path resets on
the retimed reset (the APB slave, the arbiter, the ``clk`` side of the crossing
and the repair controller), and so do the analysers. They are cleared at
F + 1, and everything else that ``rst_n`` resets is cleared at F.

============ =================================================================
Reset        Effect
============ =================================================================
``rst_n``    Every controller, collar, ring, log and the scheduler return to
             idle. From the first clock edge in reset every macro is on its
             functional port. Memory contents and soft repair are kept. Every
             register of the register map returns to its reset value, except
             those that `Repair controller registers`_ gives as reset by
             ``por_n`` only. A TAP access in flight on the register bus is
             aborted and answered with the error bit, one already performed
             reports success, and
             every access made during the reset reports an error. APB
             completes every transfer with ``pslverr``.
``por_n``    Everything ``rst_n`` resets, plus the repair registers, the
             repair controller and its loaded flag. After release the repair
             chain is loaded from the fuse controller if ``fuse_autoload`` is
             1.
``trst_n``   The TAP enters Test-Logic-Reset with IDCODE selected. A pending
             access is discarded. An access already handed to ``clk``
             completes there and its result is discarded. Nothing in the
             ``clk`` domain is reset.
============ =================================================================

The crossing is a four-phase level handshake, and neither one-sided reset
touches it. ``trst_n`` and Test-Logic-Reset leave the request line alone and
only mark the outstanding access unwanted, so its result is discarded when its
acknowledge arrives. They reach the TCK side only as the reset of the flops
they clear (the pending access, the committed access and the wanted flag),
never as a term of the request or the command load. An access raised at the
edge where a TAP reset starts is therefore performed, with its result
discarded, and a committed access not yet raised by then is discarded.
``rst_n`` clears only the ``clk`` side's armed flag. The
acknowledge and the request synchronizers reset on ``por_n`` alone. The result
and snapshot registers have no reset. Each is written in the cycle that raises
its acknowledge, and the TCK side copies it only once it sees that acknowledge.
A refused access writes the error bit alone, and the TCK side shows zero data
with an error, so result data that were never written are never shown. The
``clk`` side performs an access only when it is armed, and it arms only after
it has seen the request line low. A request that is high while the side is
unarmed or in reset (stranded by a stopped TCK, or from a flop that powered up
high) is answered with the error bit, the result data unchanged, and performs
nothing. So a reset on one side alone can neither replay nor invent an access.
A Capture-DR reports busy while a request is held, while the request line is
high, and while the TCK side still sees the acknowledge high. The TCK-side
handshake flops and the status request reset on ``por_n`` only, through a
synchronizer on TCK. The ``clk`` side arms only once its synchronizers show
levels sampled after ``por_n``, because their reset value would otherwise read
as a low request. After a TAP reset, captures report busy, with done, error and
data at 0, until an abandoned access has completed.

The retimed reset decides whether a register write lands. A write lands at the
edge at which its block acts on it, and only if the retimed reset is high
before that edge. A write acted on at F or earlier lands, and from F + 1 until
the reset ends no write lands, even on state that ``rst_n`` does not clear (the
repair window). A write acted on at F to state that ``rst_n`` clears is cleared
at the same edge. The same rule holds for a RESOURCE update of a repair
register and for the apply at the end of a run. The ``clk`` side keeps an
access in flight through ``rst_n``, and the arbiter answers it at F + 1. If the
block's answer is present at F + 1, the access has landed and it is passed on
unchanged, and otherwise the answer carries the error bit. Only the repair
window can still answer there, because every other window is cleared at F. A
TAP write that reports success has therefore landed, and one that reports an
error has not. Note that APB does not follow this rule yet: a transfer that
has not completed by F + 1 completes with ``pslverr``, as listed for APB, even
when its write has landed.

A reset ends inside the block two rising edges of its clock after the reset
pin rises, because of the reset synchronizer, and writes land again from the
next edge. In the first cycle after that, every port accepts a transfer
normally. A register access in that cycle is served, and an APB transfer whose
setup phase is in that cycle completes normally. An APB transfer set up earlier
completes with ``pslverr``.

Diagnosis capture
-----------------

Every sequencer has its own diagnosis capture. In a logging run it turns each failing loggable read into a datalog record, keeps the March syndromes of the failing words, and holds back the sequencer with issue credits when the stall policy is selected. A loggable read is a compare-enabled read in a diagnosis-mode element. Logging runs are always sequential, so one collar is active at a time and the record's collar field names it.

Records
~~~~~~~

A record is pushed in cycle 5 + I + O of the failing read, which is L cycles after its issue slot (L = 8 for type A, 7 for B, 5 for C, 6 for D and E, 10 for F, 5 for G, and 7 for H in release 1.3). It is readable from the next cycle. Record bit n appears in window word n / 32, bit n mod 32, so the record below reads as eight 32-bit words. Bits not listed read 0.

=========  ==========  ===========  ====================================================================
Bits       Word        Field        Contents
=========  ==========  ===========  ====================================================================
31:0       0 [31:0]    cycle_low    test cycle of the failing read's issue slot, bits 31:0
35:32      1 [3:0]     collar       collar index within the group, bits 3:0
40:36      1 [8:4]     element      element index
43:41      1 [11:9]    operation    operation index within the element
47:44      1 [15:12]   repeat       repeat index of the element
63:48      1 [31:16]   address      logical word address, zero-extended (normal mode), or the bitmap coordinate
65:64      2 [1:0]     cycle_high   test cycle, bits 33:32
66         2 [2]       bitmap       1 when the run used bitmap mode
67         2 [3]       collar_high  bit 4 of the collar index (release 1.3; zero in release 1.2)
95:68      2 [31:4]    (zero)
W+95:96    3 and up    fail_bits    failing bits, bit i set when data bit i read wrong, or for a search those of `TCAM collar`_. Bits at or above the collar's width are 0
=========  ==========  ===========  ====================================================================

The failing-bit field is as wide as the group's widest word (W = 144 in groups 0 and 1, 72 in group 2, 128 in group 3). In group 0, words 3 to 6 hold bits 127:0 and word 7 [15:0] holds bits 143:128. In group 2, word 5 [7:0] holds bits 71:64 and words 6 and 7 read 0. In group 3, word 7 reads 0.

In bitmap mode (RUN_CFG[4] = 1) the address field carries the physical coordinate of the failing word instead of the logical address. Each part is right-aligned in its own slot and zero-extended.

==========  ========  ===========================
Address     Field     Width used by type
==========  ========  ===========================
[2:0]       column    A and E 3, B and D 2, F and G 1, C and H 0
[12:3]      row       A 9, B and D 10, C 9, E, G and H 8, F 9
[14:13]     bank      A 2, D 1, others 0
[15]        (zero)
==========  ========  ===========================

As an example, a type B read in collar 5, element 3, operation 1, repeat 0, at logical address 0x0A31 and test cycle 0x1_0000_0123, with data bit 17 wrong, reads as word 0 = 0x0000_0123, word 1 = 0x0A31_0235, word 2 = 0x0000_0001, word 3 = 0x0002_0000, and zero above.

Buffer and credits
~~~~~~~~~~~~~~~~~~

Records are held in a first-in first-out buffer of 18 records in groups 0 and 1, 16 in group 2 and 20 in group 3. In release 1.3 group 2 holds 17, because type H's L of 7 is the deepest of that group. A stored record keeps the 68 bits of words 0 to 2 that are not always zero (67 in release 1.2) and the W failing bits, so in release 1.3 the buffers hold 3,816 bits in groups 0 and 1, 2,380 in group 2 and 3,920 in group 3, and stay in flops. Software reads the oldest record (the head) through DLOG_HEAD0 to DLOG_HEAD7 and removes it with a write to DLOG_POP. The head changes only on a pop, or when a record is pushed into an empty buffer, so a software read of the eight words between two pops is always consistent.

Under the stall policy (RUN_CFG[3] = 0) the sequencer issues loggable reads against credits. An address group is the run of up to 8 operations that one element applies to one address in one repeat. Let n be the number of loggable operations in the element. The credit count C is a register, set to the buffer depth by reset and at the start of every run, and it is not touched at pass boundaries. In every cycle t:

  C(t+1) = C(t) - R(t+1) + P(t) + Q(t)

where R(t+1) = n when the first operation of an address group with n > 0 is in the issue register in cycle t+1, P(t) = 1 when the fail return register holds, in cycle t, a loggable read whose result will not be pushed (it passed, or the resume filter suppresses it), and Q(t) = 1 when a DLOG_POP write takes effect in cycle t, the cycle in which that register write completes and the head is removed. The first operation of an address group with n > 0 may enter the issue register in cycle t+1 only if C(t) >= n. Otherwise cycle t+1 is a stall cycle. The issue register is empty, the test cycle does not advance, and the same check is made in cycle t+1. Groups with n = 0 and pause cycles never wait. A failing loggable read keeps its credit, which becomes the record's place in the buffer and returns when that record is popped.

Because a group reserves all its credits before its first operation, a stall only ever falls between two addresses, and the next operation after it is exactly the one that would have issued. A run in which nothing fails never stalls, because at most L credits are ever held by reads in flight and the depth is at least L + 10. DLOG_STALLS counts stall cycles, so a test can check both facts.

Drop policy
~~~~~~~~~~~

Under the drop policy (RUN_CFG[3] = 1) the sequencer never waits and C is not used. A record that finds the buffer full in its push cycle is dropped. Occupancy is judged at the start of the cycle, so a pop in the push cycle does not save it. The first drop puts the pass into a dropping state that lasts until the pass ends, and every later record of that pass is dropped as well, so the last record kept from a pass always comes before the first one lost. Each dropped record increments DLOG_DROPPED, sets the overflow bit and sets the collar's bit in DLOG_DROP_MASK. The next pass starts logging again if there is space.

Resume
~~~~~~

A resume run (RUN_CFG[5] = 1) completes a log that lost records to the drop policy, without any stall in the memory's access stream. It runs one sequential pass of the programmed test on the collar named in RESUME_CFG, whatever the collar enable mask holds, starting from test cycle 0. When RESUME_CFG[8] is 1, loggable reads whose test cycle is less than or equal to RESUME_CYCLE push no record and are not counted as drops. Their credits return as for a passing read. When RESUME_CFG[8] is 0 nothing is suppressed, which is what a pass needs when its first record was already dropped. Software sets RESUME_CYCLE to the test cycle of the last record it holds from the collar.

Only a logging run can be a resume run. When the program has no diagnosis element, RUN_CFG[5] is ignored and the run is exactly the run it would be with the bit clear: it tests every collar enabled in COLLAR_EN, parallel or sequential as RUN_CFG[2] selects, feeds the analysers when RUN_CFG[7] is 1 and applies at the end when RUN_CFG[6] is 1. We chose this because a production flow can leave the bit set after a diagnosis session, and a March test that quietly ran one collar would let the others pass untested. For example, March C- with COLLAR_EN = 16'h0130 and RUN_CFG[5] set tests collars 4, 5 and 8 whatever RESUME_CFG holds.

We want a replay to see the repair state that the original pass saw. The replay does not feed the redundancy analysers, and apply-at-end (RUN_CFG[6]) has no effect in any logging run, so a run cannot change the repair state on its own. If the collar's repair register has been written (by APPLY, CLEAR, LOAD or a RESOURCE write) since the start of the group's last logging run that was not a resume run, the resume run still goes ahead, and DLOG_STATUS[12] is set at its start to flag that the replay ran on a different repair state. Syndromes are gathered in a replay as in any logging run.

Every start of a run of this sequencer clears the buffer, C (back to the depth), DLOG_STATUS flags, DLOG_PUSHED, DLOG_DROPPED, DLOG_STALLS, DLOG_DROP_MASK and the syndrome table in the ``run_start`` cycle, S + 1 of `Pass timing`_. Records that software has not popped are lost at that point. A DLOG_POP that completes in that cycle returns no error and has no further effect. The cleared values show from cycle S + 2, and those of the syndrome table from cycle S + 3.

March syndromes
~~~~~~~~~~~~~~~

Every compare-enabled read operation of the program gets a read index in program order, counting element by element and operation by operation, in normal and diagnosis elements alike. Repeats of an element share its indices. Indices 0 to 63 map to syndrome bits 0 to 63. SYN_STATUS[9] is set at the start of a logging run whose program has more than 64 compare-enabled reads, and SYN_STATUS[10] is set when a read with index 64 or more actually fails.

In a logging run, every failing compare-enabled read with index below 64 is presented to the syndrome table in its push cycle (cycle 5 + I + O), whether or not its record is kept, dropped or suppressed. The key is the collar and the logical address, also in bitmap mode.

1. A read whose logical address is outside SYN_RANGE (low and high bounds inclusive) changes no entry and increments SYN_OUTSIDE.
2. If a valid entry has the same collar and address, the read's bit is set in it.
3. Otherwise the lowest-numbered invalid entry is allocated with this key and the read's bit.
4. If all eight entries are valid, nothing changes, SYN_STATUS[8] is set and SYN_OVERFLOW counts the read.

One read is processed per cycle in issue order. When two failing reads of the same word arrive in consecutive cycles, the result is the same as if the first had been written before the second was looked up, and software never sees the difference. Likewise, a read of the head in the cycle after a push into an empty buffer returns the new record.

A failing read with index 64 or more only sets SYN_STATUS[10]. It changes no entry and is counted in neither SYN_OUTSIDE nor SYN_OVERFLOW, whatever its address. An entry that is not valid reads 0 in all four of its words.

The table settles a read one cycle after its push cycle, and it answers a register access two cycles after the request, so a read requested in the cycle after the push cycle already sees the result. The clear at the start of a run removes the effect of every read presented up to and including the cycle of the clear.

A broken bit line can fail far more words than the table holds. Software then repeats the run with SYN_RANGE split into smaller pieces until SYN_STATUS[8] stays clear for each piece. The range is a configuration register, so it is set while the scheduler is idle.

Registers
~~~~~~~~~

The offsets are within the sequencer's window (base 0x1000 x (g + 1)). Registers marked locked are configuration registers. A write to them while the scheduler is not idle completes with error and no effect. A write to a read-only register, or any access to an offset in 0x800 to 0x9FF or 0xA00 to 0xAFF not listed here, completes with error and no effect, and such a read returns 0. Reads have no side effect.

=======  ================  ======  ===========  ===========================================
Offset   Register          Access  Reset        Contents
=======  ================  ======  ===========  ===========================================
0x800    DLOG_HEAD0        RO      0            head record word 0. Words 0 to 7 at 0x800 to 0x81C. All 0 when the buffer is empty
0x820    DLOG_POP          WO      \-           any write removes the head record. Error and no effect when the buffer is empty. Reads 0
0x824    DLOG_STATUS       RO      0x100        see below
0x828    DLOG_PUSHED       RO      0            records pushed in this run, saturating at 0xFFFF_FFFF
0x82C    DLOG_DROPPED      RO      0            records dropped in this run, saturating
0x830    DLOG_STALLS       RO      0            stall cycles in this run, saturating
0x834    DLOG_DROP_MASK    RO      0            [15:0] one bit per collar whose pass dropped a record ([17:0] in group 2 in release 1.3)
0x840    RESUME_CFG        RW      0            Locked. [3:0] resume collar ([4:0] in release 1.3), [8] suppress enable
0x844    RESUME_CYCLE_LO   RW      0            Locked. Resume cycle bits 31:0
0x848    RESUME_CYCLE_HI   RW      0            Locked. [1:0] resume cycle bits 33:32
0xA00    SYN_LOW[e]        RO      0            entry e (0 to 7) at 0xA00 + 16e. Syndrome bits 31:0
0xA04    SYN_HIGH[e]       RO      0            syndrome bits 63:32
0xA08    SYN_KEY[e]        RO      0            [15:0] logical address, [19:16] collar ([20:16] in release 1.3), [31] valid
0xA0C    (reserved)        RO      0            reads 0 without error
0xA80    SYN_STATUS        RO      0            [3:0] valid entries (0 to 8), [8] overflow, [9] program has more than 64 reads, [10] a read past index 63 failed
0xA84    SYN_OVERFLOW      RO      0            failing reads that found the table full, saturating
0xA88    SYN_OUTSIDE       RO      0            failing reads outside SYN_RANGE, saturating
0xA8C    SYN_RANGE         RW      0xFFFF0000   Locked. [15:0] low address, [31:16] high address. Low above high admits no word
=======  ================  ======  ===========  ===========================================

===========  ===================================================================
DLOG_STATUS  Meaning
===========  ===================================================================
[4:0]        records in the buffer
[8]          empty
[9]          full
[10]         overflow (a record was dropped in this run)
[11]         the current or last run used bitmap mode
[12]         the resume run found its collar's repair register changed since the original run. 0 after any other run
===========  ===================================================================

Clearing the log
~~~~~~~~~~~~~~~~

``rst_n`` and ``por_n`` empty the buffer, set C to the depth, clear every count, flag and syndrome entry, and return RESUME_CFG, RESUME_CYCLE and SYN_RANGE to their reset values. The change-tracking behind DLOG_STATUS[12] is also cleared, so a resume after a warm reset reports no change.

Capture details
~~~~~~~~~~~~~~~

The datalog page answers every access two cycles after its request, because a head read first reads the record store. A head read returns the buffer as it stood in the request cycle, so a read requested in the push cycle of a record into an empty buffer returns 0 and the read one cycle later returns the record.

A DLOG_POP write completes, in the sense of Q(t), in the cycle in which the datalog page answers it. The arbiter and the APB slave each add a register, so an APB write to DLOG_POP whose ``pready`` is high in cycle p has Q(p - 2) = 1. A group stalled for that one credit then enters the issue register in cycle p and reaches the memory pins in cycle p + 1.

A resume run never stalls, whatever RUN_CFG[3] holds. Like a run under the drop policy it leaves C at the depth, and a record that finds the buffer full is dropped by the rules of `Drop policy`_. We chose this because a stall in a replay would change the access stream that the replay is meant to reproduce. DLOG_STALLS therefore reads 0 after any resume run.

A resume run whose collar is invalid for the program runs no pass and ends at once, with the collar's bit set in INVALID_MAP. During a resume run ``seq_collar_enable`` carries only the resume collar, so the scheduler's demand is that collar's weight.

DLOG_STATUS[11] follows RUN_CFG[4] of the current or last run, whether or not that run logs.

The change tracking behind DLOG_STATUS[12] keeps one bit per collar. The bits are cleared at the start of every logging run that is not a resume run, and a repair event sets its collar's bit. A repair event in the cycle in which such a run starts counts as before the run, because the run's first operation comes later. At the start of a resume run DLOG_STATUS[12] takes the bit of the resume collar, including an event in that same cycle.

The start of every other run clears DLOG_STATUS[12], whether or not the run logs. A run that does not log leaves the tracking bits as they are. For example, after an original run, a RESOURCE write to collar 4 and a March C- run, DLOG_STATUS[12] reads 0, and a resume run of collar 4 then sets it.

Redundancy analysis and repair
------------------------------

Types A, B and D have 2 spare rows and 2 spare columns per instance. A spare row replaces one physical row (one word line of one bank) and a spare column replaces one data bit (one I/O) in every word. The 24 repairable instances are numbered by repair index r: group 0 collars 0 to 7 are r = 0 to 7, group 1 collars 0 to 7 are r = 8 to 15, and group 2 collars 0 to 7 are r = 16 to 23. Each has its own analyser and its own repair register.

Repair register and repair port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Repair register r drives ``mem_repair[42*r +: 42]``. A physical row address is {bank, row}, right-aligned (11 bits for A and D, 10 for B). An I/O index is right-aligned (8 bits for A, 7 for B and D). Unused upper bits are forced to 0 whenever the register is loaded, whatever the source.

=======  ==========  ============================================
Bits     Field       Meaning
=======  ==========  ============================================
1:0      row_en      spare row 1 and 0 enables
12:2     row0_addr   physical row replaced by spare row 0
23:13    row1_addr   physical row replaced by spare row 1
25:24    col_en      spare column 1 and 0 enables
33:26    col0_io     I/O replaced by spare column 0
41:34    col1_io     I/O replaced by spare column 1
=======  ==========  ============================================

The SRAM model stores the spares as extra word lines and extra bit lines. An access to physical row p uses spare row s when row_en[s] is 1 and the matching row0_addr or row1_addr equals p (spare row 0 wins if both match). Data bit i of every word uses spare column k when col_en[k] is 1 and colk_io equals i (spare column 0 wins if both match). Both can apply at once, and then bit i of a replaced row comes from the cell where the spare row crosses the spare column. Spare cells power up with unknown contents and can carry injected faults like any other cell.

Analyser inputs
~~~~~~~~~~~~~~~

An analyser is fed by its collar in any run with RUN_CFG[7] = 1, parallel or sequential, except a resume run. It takes every failing compare-enabled read of its collar at the compare register (cycle 3 + I + O), whatever the element mode, one word per cycle. From the read it uses the physical row p = {bank, row} and the set S of failing I/Os. The first stage registers p, the count c of failing I/Os saturated at 5 and the lowest four members of S. The second stage applies the rules below, and every word sees the state left by all earlier words.

At the start of its collar's pass the analyser takes the applied spares from the repair register. A spare is applied when its enable is set there. Free spares are those neither applied nor allocated in this run. The fault list (8 entries, slots 0 to 7, each a row and an I/O) is emptied, and the allocation, flags and counts of the last analysis are cleared. An analyser whose collar is not enabled, or whose test is invalid, keeps its last result.

Rules for one failing word
~~~~~~~~~~~~~~~~~~~~~~~~~~

Only spares allocated in this run mask failures. A failure seen through an applied spare came from the spare itself, because the repair port redirected the access, so it is treated as a defective spare. New spares are always the lowest-numbered free spare of their kind, and rows and I/Os are handled in ascending order. Once the memory is marked unrepairable, later words are ignored and the state is frozen.

1. **Unrepairable already.** Ignore the word.
2. **Applied spare row.** When p is an applied row, the bits came from that spare row. If c = 5, mark unrepairable. Otherwise each failing I/O is checked in ascending order. It is skipped if a spare column was allocated to it in this run. If it is an applied column, the bad cell is where the two spares cross, and the memory is marked unrepairable. Any other failing I/O needs a column. If more columns are needed than are free, mark unrepairable, else allocate them. Go to step 8.
3. **Masked row.** When a spare row was allocated to p in this run, ignore the word.
4. **Must-repair by count.** When c = 5, allocate a spare row to p, or mark unrepairable if none is free. Go to step 8.
5. **Masking.** Remove from S the I/Os that have a spare column allocated in this run. If S is empty, ignore the word.
6. **Applied spare column.** When S holds an applied column, the failure came from that spare column and only a new row can fix it. Allocate a spare row to p (or mark unrepairable if none is free) and go to step 8.
7. **List check.** Against the state before this word, evaluate the row rule, that the distinct I/Os listed at p together with S exceed the free columns, and for each I/O in S the column rule, that the distinct rows listed with that I/O together with p exceed the free rows. If the row rule holds, allocate a spare row to p (unrepairable if none is free) and go to step 8. Otherwise allocate a spare column to every I/O whose column rule holds, then insert every remaining point (p, i) that is not yet listed into the lowest free slots, I/Os in ascending order. If fewer slots are free than points to insert, mark unrepairable. The word then makes no other change, not even its column allocations.
8. **Cleanup.** Remove every list entry whose row or I/O received a spare in this word. Remaining entries keep their slots.

The column rule can never ask for more columns than are free, because the row rule would then have held. Every allocation above is forced, because a map that the spares can cover has no other way to cover those points. Each row in the list has at most two I/Os and each I/O at most two rows, so a coverable map never fills more than 8 slots.

Final allocation
~~~~~~~~~~~~~~~~

When the collar's pass has ended and the last word has left the second stage, the analyser covers what remains in the list. Let fr and fc be the free rows and columns. It tries every sequence of fr letters R and fc letters C in lexicographic order with R before C (for fr = 2 and fc = 2: RRCC, RCRC, RCCR, CRRC, CRCR, CCRR). For one sequence it walks the letters in order. At each letter it stops if no entry is uncovered, and otherwise takes the uncovered entry in the lowest slot and gives the next free spare row to that entry's row (R) or the next free spare column to its I/O (C). The first sequence after which no entry is uncovered is kept, with the spares it used. An empty list needs no spare. If no sequence covers the list, the memory is unrepairable.

The walk branches on the two ways of covering the first uncovered point, so it is a complete search of the list. Together with the forced decisions above, the analyser repairs every fault map that the free spares can repair, which meets the 98% target on type B with margin.

As an example, take a type B instance with no applied spares. Failing words at row 10 with I/O 3, row 10 with I/O 40 and row 10 with I/Os 41 and 42 arrive in that order. The first two are listed in slots 0 and 1. The third makes four distinct I/Os at row 10 against two free columns, so spare row 0 goes to row 10 and both entries are removed. Failures at row 200 with I/O 5 and row 300 with I/O 6 are then listed in slots 0 and 1, because neither rule holds for them. The final allocation has fr = 1 and fc = 2 and tries RCC first. R gives spare row 1 to row 200 and C gives spare column 0 to I/O 6, which covers the list, so the result is row0_addr = 10, row1_addr = 200, col0_io = 6, row_en = 2'b11 and col_en = 2'b01. Had the last failure been at row 300 with I/O 5, the column rule would have held for I/O 5 (rows 200 and 300 against one free row), and spare column 0 would have gone to I/O 5 in the second stage with nothing left for the final allocation. The order decides which of several valid repairs is chosen, and the reference model must follow it.

`Analyser timing and corner cases`_ gives the cycles of the walk.

Analyser timing and corner cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The analysis of a collar begins in the first cycle since ``run_start`` in which its ``collar_active`` bit is set and ``run_analysis`` is 1. That cycle takes the applied spares and clears the list, the result, the flags and the counts. ``RESULT`` shows the applied spares plus every allocation made so far, so it is only final once the pass has ended.

The failing bits are encoded straight from the compare register (cycle 3 + I + O) and registered. In the next cycle they are registered again together with {bank, row} from the shadow (cycle 4 + I + O), and the decision stage works on the word in cycle 5 + I + O. The last word of a pass is therefore decided in the ``pass_end`` cycle, and the walk of the final allocation starts in the cycle after it, walk cycle 1. With n = fr + fc, letter k of order i (both counted from 0) is taken in walk cycle ``i * n + k + 1``, so the cycle that checks a finished order also takes the first letter of the next one. When order i is the first to leave no entry uncovered, after k of its letters, the walk ends in walk cycle ``i * n + k + 1``. When no order covers the list, it ends with the check of the last order, in walk cycle ``m * n + 1`` for m orders. An empty list or a memory that is already unrepairable ends the walk in walk cycle 1. The longest walk, six orders of four letters with no cover, therefore takes 25 cycles. In the example of `Final allocation`_, RCC covers the list after two letters, so the walk ends in walk cycle 3.

``busy`` is high from the ``pass_end`` cycle through the last walk cycle. When the last pass of a run is analysed and the run ends normally, ``ctrl_done`` therefore falls in the cycle after the last walk cycle of the analysers that the run's own passes started (see `Run flags`_).

These cases are settled as follows.

- A word that marks the memory unrepairable changes neither the spares nor the list. Columns that rule 2 or rule 7 would have allocated for it are not allocated.
- ANALYSIS[5] is set by every word at an applied row (rule 2) and by every word whose unmasked I/Os hold an applied column (rule 6), also when the word then marks the memory unrepairable.
- ANALYSIS[6] is set by every failing word that arrives while the memory is not yet unrepairable.
- ANALYSIS[11:8] is taken in walk cycle 1, also when the memory is already unrepairable.
- An aborted pass has no ``pass_end``, so the walk does not run. The pending flag stays clear, ANALYSIS[0] keeps its value, and the partial state stays visible until the next analysed pass of the collar.
- A walk still running when its run is aborted goes on after ``ctrl_done`` until it ends or until the first cycle of the collar's next analysed pass, which drops it with the rest of the old analysis (ANALYSIS[0] is then set only if that cycle was the walk's last). A run that does not analyse the collar leaves the walk to finish, and its apply-at-end loads the walk's result only if its last walk cycle is before that ``ctrl_done``.
- In a run without analysis the analyser ignores its collar entirely and keeps its last result and pending flag.

Pending result and apply
~~~~~~~~~~~~~~~~~~~~~~~~

The result is held pending. Its 42-bit value is the repair register value taken at the start of the pass with this run's allocations added. It is valid when the analysis finished without marking the memory unrepairable, including a pass with no failure. A pending result goes into the repair register in one of two ways:

- At the end of a non-logging run with RUN_CFG[6] = 1, every analyser of the group with a valid pending result loads it.
- An APPLY command loads it for every repair index selected in REPAIR_MASK that has a valid pending result. Other selected indices are left alone without error.

A load clears the pending flag. An unrepairable result is never loaded. The next analysed pass starts from the repair register, so a rerun adds to the spares already in use.

Apply-at-end happens in the cycle of the sequencer's ``ctrl_done`` and is skipped when the run ends with ``ctrl_error`` (aborted or timed out), so a cut-short analysis stays pending until software decides.

The collar's STATUS repair field shows the newest news first:

=====  ==================================================================
Value  Shown when
=====  ==================================================================
3      the analyser marked the memory unrepairable
1      otherwise, a pending result is valid
2      otherwise, the repair register has a row or column enable set
0      none of the above
=====  ==================================================================

Repair controller registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The repair window is 0x6000 to 0x6FFF. The repair registers, REPAIR_MASK, REPAIR_STATUS and REPAIR_TIMEOUT are reset by ``por_n`` only. The analyser views (REPAIR_PENDING, REPAIR_UNREP, RESULT and ANALYSIS) are also cleared by ``rst_n``. A command is refused with error and no effect while the repair controller is busy, while the scheduler is not idle, or when its code is not listed. LOAD and STORE are also refused in the two cycles in which a ring master commits a RESOURCE update, which are the cycle that finds the controller idle and the update cycle. A STORE therefore never saves a repair register that a ring write is about to change. A write to a read-only register, or any access to an unlisted offset, completes with error and no effect.

=============  ===============  ======  =========  ===========================================
Offset         Register         Access  Reset      Contents
=============  ===============  ======  =========  ===========================================
0x6000         REPAIR_CMD       WO      \-         [3:0] command: 1 LOAD, 2 STORE, 3 APPLY, 4 CLEAR. Reads 0
0x6004         REPAIR_MASK      RW      0xFFFFFF   [23:0] repair indices for APPLY and CLEAR
0x6008         REPAIR_STATUS    RO      see below  see below
0x600C         REPAIR_TIMEOUT   RW      0xFFFFFF   [23:0] fuse handshake timeout in cycles
0x6010         REPAIR_PENDING   RO      0          [23:0] pending result valid per repair index
0x6014         REPAIR_UNREP     RO      0          [23:0] unrepairable per repair index
0x6100 + 8r    REPAIR_REG_LO    RO      0          repair register r, bits 31:0
0x6104 + 8r    REPAIR_REG_HI    RO      0          [9:0] repair register r, bits 41:32
0x6200 + 8r    RESULT_LO        RO      0          analyser r allocation (applied plus this run), bits 31:0
0x6204 + 8r    RESULT_HI        RO      0          [9:0] bits 41:32
0x6300 + 4r    ANALYSIS[r]      RO      0          analyser r status, see below
=============  ===============  ======  =========  ===========================================

LOAD and STORE run the fuse transfer described in the next section and keep the controller busy until it ends. APPLY copies pending results and CLEAR zeroes the selected repair registers. Both complete in the cycle of the write and leave the controller idle.

=========  ============================================================
Bits       REPAIR_STATUS
=========  ============================================================
[0]        busy (also SCHED_STATUS[4]). Reset value is the ``fuse_autoload`` strap
[1]        loaded, set when a LOAD passes its checks (also SCHED_STATUS[5]). Cleared by ``por_n`` and by a LOAD that fails
[2]        last LOAD found no valid header (blank or foreign fuse image)
[3]        last LOAD failed its CRC
[4]        last fuse transfer timed out
[5]        last STORE completed
[7:6]      (zero)
[11:8]     code of the last accepted command (0 after ``por_n``, 1 for an autoload)
=========  ============================================================

=========  ============================================================
Bits       ANALYSIS[r]
=========  ============================================================
[0]        analysed, a pass with analysis has finished since reset
[1]        pending result valid
[2]        unrepairable
[4:3]      cause: 0 none, 1 a forced spare was not free (or cannot exist, where two spares cross), 2 fault list full, 3 final allocation found no cover
[5]        a failure was seen through an applied spare
[6]        at least one failing word was fed
[11:8]     list entries left before the final allocation (0 to 8)
[13:12]    spare rows allocated during the pass (steps 2 to 7)
[15:14]    spare columns allocated during the pass
[17:16]    spare rows allocated by the final allocation
[19:18]    spare columns allocated by the final allocation
=========  ============================================================

Analysers, their pending results and ANALYSIS are cleared by ``rst_n`` and ``por_n``. The repair registers, the loaded flag and the repair controller (including a fuse transfer in progress) are not touched by ``rst_n``, so soft repair survives a warm reset under functional traffic.

Start, APPLY and RESOURCE writes are refused while the repair controller is busy, and a RESOURCE write whose update meets a busy controller is dropped with ``RING_CTRL.error``. Outside a run, APPLY, CLEAR, a LOAD update and a RESOURCE update can all change a repair register, and the one that lands last wins. APPLY and CLEAR land in the cycle their write completes, a RESOURCE write at its ring update, and a LOAD at the update cycle given below. Should two land in one cycle, a LOAD update beats CLEAR, CLEAR beats a pending result (APPLY or apply-at-end), and a pending result beats a RESOURCE write. Every load of a repair register, even one that leaves its value unchanged, gives one ``repair_written`` pulse.

The window answers every access two cycles after its request. REPAIR_MASK and REPAIR_TIMEOUT can be written at any time, and a new timeout applies at once, also to a transfer in progress. Bits 5:2 of REPAIR_STATUS describe the last fuse transfer and are cleared when a LOAD or STORE is accepted. A LOAD sets both bits 2 and 3 when both checks fail, as a blank fuse does. The loaded flag is cleared at the end of a LOAD that does not update the repair registers, whether it failed a check or timed out before its frame was complete.

Repair chain and fuse controller
--------------------------------

The repair chain links the 24 repair registers through a 42-bit shadow stage in each, 1008 bits in all. We shift the shadow stages rather than the registers themselves so that the repair ports stay steady under functional traffic while the chain moves. A STORE copies the repair registers into the chain and shifts it out. A LOAD shifts into the chain and updates all 24 repair registers together, only if the image passes its checks.

Transfer format
~~~~~~~~~~~~~~~

A transfer carries one 1040-bit frame, bit f[0] first.

===============  ========================================================
Frame bits       Contents
===============  ========================================================
f[15:0]          header 0xC35A, bit 0 first
f[16+42r+k]      repair register r bit k, for r = 0 to 23 and k = 0 to 41
f[1039:1024]     CRC, bit 0 first
===============  ========================================================

The CRC uses the polynomial 0x1021 and starts at 0xFFFF. For each bit b of f[0] to f[1023] in order, the controller computes feedback = b XOR crc[15], shifts crc left by one, and XORs in 0x1021 when the feedback is 1. No final XOR is applied. A LOAD whose header differs from 0xC35A sets REPAIR_STATUS[2], one whose CRC differs sets REPAIR_STATUS[3], and neither updates a repair register. A blank fuse reads all zeros, so it fails on the header.

Port protocol
~~~~~~~~~~~~~

All four outputs come from flops and both inputs are registered on entry. A fuse controller clocked by ``clk`` sees the following, with q the cycle in which ``fuse_req`` rises.

==================  ======================================================================
Cycle               Event
==================  ======================================================================
q                   ``fuse_req`` rises, ``fuse_write`` is 1 for STORE and 0 for LOAD and holds until ``fuse_req`` falls
a > q               the fuse controller raises ``fuse_ack`` when it is ready, and holds it
s = a + 2           ``fuse_shift`` rises and stays high for exactly 1040 cycles, s to s + 1039
s + k               STORE: ``fuse_sdo`` carries f[k]. LOAD: ``fuse_sdi`` must carry f[k]
s + 1040            ``fuse_shift`` and ``fuse_req`` fall
b                   first cycle with ``fuse_ack`` low, after programming for a STORE and at any time for a LOAD
b + 2               REPAIR_STATUS busy reads 0
==================  ======================================================================

For a LOAD the fuse controller presents bit 0 by cycle s and moves to the next bit after every clock edge at which ``fuse_shift`` was 1. A LOAD that passes its checks updates the repair registers so that ``mem_repair`` shows the new value from cycle s + 1042. ``fuse_sdo`` is 0 outside a STORE's shift cycles.

``fuse_req`` never rises while ``fuse_ack`` is high. If ``fuse_ack`` does not rise within REPAIR_TIMEOUT cycles of q, or does not fall within REPAIR_TIMEOUT cycles of s + 1040, the controller drops ``fuse_req`` if it is still high, sets REPAIR_STATUS[4], and ends busy. The next LOAD or STORE then waits, under the same timeout, for ``fuse_ack`` to fall before it raises ``fuse_req``. A LOAD whose frame arrived complete still updates the repair registers when the falling edge times out.

With T the value of REPAIR_TIMEOUT, the limits are exact to the cycle:

=========================================  =====================================================
Case                                       Result
=========================================  =====================================================
``fuse_ack`` high by cycle q + T           accepted, s = a + 2
``fuse_ack`` still low in cycle q + T      ``fuse_req`` falls and busy reads 0 in cycle q + T + 2
``fuse_ack`` low by cycle s + 1040 + T     accepted, busy reads 0 in cycle b + 2
``fuse_ack`` still high in s + 1040 + T    busy reads 0 in cycle s + 1040 + T + 2
=========================================  =====================================================

For example, with T = 30 a fuse controller that raises ``fuse_ack`` 30 cycles after ``fuse_req`` rose is served, and one that takes 31 cycles sees ``fuse_req`` fall in cycle q + 32.

Autoload
~~~~~~~~

When ``fuse_autoload`` is 1, busy is 1 throughout ``por_n`` and ``fuse_req`` rises (with ``fuse_write`` 0) in the second cycle after ``por_n`` is released inside the block, which is cycle c + 3 when the pin rises in cycle c, so a start in the first cycle after reset is already refused. The strap is read only then. When the strap is 0, the repair registers stay 0 until a LOAD, APPLY or RESOURCE write.

Fuse controller model
~~~~~~~~~~~~~~~~~~~~~

The testbench model holds one 1040-bit image, all zeros unless a test preloads one. It raises ``fuse_ack`` a programmable number of cycles after ``fuse_req`` (default 4). A STORE replaces the whole image after a programming time (default 2,000 cycles) counted from the fall of ``fuse_req``, and ``fuse_ack`` stays high until then. Whether a real fuse macro can rewrite an image is the fuse controller's business and outside this block. The model flags an error for ``fuse_shift`` without ``fuse_ack``, a change of ``fuse_write`` while ``fuse_req`` is high, ``fuse_req`` rising while ``fuse_ack`` is high, more than 1040 shift cycles, and an unknown value on any input. A request that falls before 1040 shifts leaves the image as it was. The model reports that as an error unless ``por_n`` was asserted at the time.

The model's timing is exact, so tests can count on it. With ``fuse_req`` rising in cycle q and falling in cycle f, ``fuse_ack`` rises in cycle q + d for a delay d of at least 1 (q + 1 for 0). For a LOAD it falls in cycle f + 1. For a STORE it falls in cycle f + P, where P is the programming time, and the new image is in place from that cycle. Load data follows the rule of `Port protocol`_, bit k while k shifts have been sampled. A STORE whose programming is cut short by ``por_n`` leaves the image as it was, as a fuse macro losing power would. Two test hooks stand in for a broken fuse controller. One keeps ``fuse_ack`` low for the rise timeout, and then a request that falls before ``fuse_ack`` is not an error. The other holds ``fuse_ack`` high for the fall timeout while the model still shifts.

Flash BIST and flash collar
---------------------------

The flash controller runs one flash program on one or both banks. Each bank has its own engine with its own step pointer, loop counters and timers, so in a parallel run the two banks proceed independently and their busy times need not match. A flash collar sits between the controller and each bank and registers every output once and every input once.

Bank ports
~~~~~~~~~~

======================  ====  =====  ==================================================================
Port (bank b at [b])    Dir   Width  Meaning
======================  ====  =====  ==================================================================
``fl_cmd_valid``        out   1      a command is presented this cycle (one cycle per command)
``fl_cmd``              out   3      0 READ, 1 PROGRAM, 2 ERASE_SECTOR. 3 to 7 reserved
``fl_addr``             out   16     word address. ERASE_SECTOR uses [15:9] as the sector
``fl_wdata``            out   64     PROGRAM data. Bits that are 0 get programmed, bits that are 1 are left as they are
``fl_pulse``            out   1      high-voltage enable for the PROGRAM or ERASE_SECTOR command before it
``fl_test``             out   1      the bank is driven by the BIST
``fl_rdata``            in    64     read data
``fl_busy``             in    1      the bank is busy and takes no command or pulse
``flf_cmd_valid`` etc.  in    same   functional side, passed to the bank while ``fl_test`` is 0
======================  ====  =====  ==================================================================

While ``fl_test[b]`` is 0 the collar passes ``flf_cmd_valid``, ``flf_cmd``, ``flf_addr``, ``flf_wdata`` and ``flf_pulse`` straight through to the bank with no flop, and ``fl_rdata`` and ``fl_busy`` go to the CPU's flash controller outside this block. While ``fl_test[b]`` is 1 the functional inputs are ignored and the collar drives the bank from its output register. ``fl_cmd_valid`` and ``fl_pulse`` are 0 in every cycle without a BIST action. The functional flash controller must be quiet before a flash run starts, because the switch to test cuts whatever it is doing.

Bank protocol and model
~~~~~~~~~~~~~~~~~~~~~~~

An erased cell reads 1. A PROGRAM or ERASE_SECTOR command arms the bank and the pulse that follows does the work. The bank model has these parameters, and every run of the testbench states them.

=========  =======================================================================  =========
Name       Meaning                                                                  Default
=========  =======================================================================  =========
A          read access time                                                         3
B          busy latency, 1 or 2                                                     2
Tsetup     busy cycles after a PROGRAM or ERASE_SECTOR command, may be 0            2
Trec       busy cycles after the pulse falls                                        4
Tprog      least pulse length that programs                                         2,000
Terase     least pulse length that erases                                           200,000
=========  =======================================================================  =========

After a READ in cycle c, ``fl_rdata`` is unknown in cycles c + 1 to c + A - 1 and holds the word from c + A until the next command. After a PROGRAM or ERASE_SECTOR command in cycle c, ``fl_busy`` is high in cycles c + B to c + B + Tsetup - 1. For a pulse high in cycles p to p + P - 1, ``fl_busy`` is high in cycles p + B to p + P - 1 + B + Trec. The two busy spans may merge. A pulse of at least Tprog (or Terase) cycles programs the armed word (or erases the armed sector to all ones) when it falls. A shorter pulse, such as an aborted one, has no effect. The model flags an error for any of the following:

- a command or a rising pulse while its own busy is high, or a command while the pulse is high
- a pulse without a PROGRAM or ERASE_SECTOR command since the last pulse
- a reserved command code, or an unknown value on a control input

Fault model
~~~~~~~~~~~

The model gives each sector 64 word lines of 8 words. Sectors 2k and 2k + 1 sit side by side on the same word lines, so two words share a word line when their addresses differ only in bits [2:0] and bit 9. Within a sector, words with equal address bits [2:0] share a local bit line for each data bit, and sectors with equal address bit 9 share global bit lines. Besides stuck-at-0 and stuck-at-1 cells, the model injects the following cell faults. The disturbance faults are taken from the list of flash-specific faults in "An efficient fault detection and diagnosis methodology for volatile and non-volatile memories", section 2.2.

==========================  ==================================================================================
Fault                       Behaviour of the victim cell (word w, bit i)
==========================  ==================================================================================
slow program (n)            needs n effective program pulses before it reads 0
word-line program disturb   becomes 0 after an effective program pulse on another word of its word line
bit-line program disturb    becomes 0 after an effective program pulse that programs bit i of another word on its local bit line
word-line erase disturb     becomes 1 after an effective erase of the other sector that shares its word line
bit-line erase disturb      becomes 1 after an effective erase of any other sector on its global bit lines
over-erase                  after an effective erase of its sector, bit i reads 1 in every word on its local bit line until the cell is programmed again
over-program (n)            once programmed, needs n effective erase pulses of its sector before it reads 1 again
==========================  ==================================================================================

Timing rules
~~~~~~~~~~~~

We count every time here in port cycles at the bank, from cycle 0, the cycle in which the controller sees its start. The controller only issues an action (a command or the start of a pulse) when the bank cannot be busy. Because ``fl_busy`` takes B (at most 2) cycles to rise and then one cycle each through the collar's input and output registers, the controller treats ``fl_busy`` as high in the cycles before c + 2 after a command in cycle c, and before f + 2 after a pulse whose first low cycle is f. The bank must raise busy within 2 cycles and keep it high without a gap until the operation is over. A decision made on ``fl_busy`` in cycle j reaches the port in cycle j + 3. This gives four rules, which fix every cycle of a run:

1. READ in cycle c compares ``fl_rdata`` of cycle c + RW, where RW is FL_READ_WAIT and must be at least A. The next action is at c + RW + 3.
2. PROGRAM or ERASE_SECTOR in cycle c. The next action is at j + 3, where j is the first cycle at or after c + 2 with ``fl_busy`` low.
3. A pulse is high for exactly P cycles (FL_PROG_PULSE or FL_ERASE_PULSE), p to p + P - 1. The next action is at j + 3, where j is the first cycle at or after p + P + 2 with ``fl_busy`` low.
4. Each step costs one cycle on entry. If E is the earliest cycle for the next action after a step's last action, the next step's first action is at E + 1. A LOOP step, whether it jumps or not, adds one more cycle, and a PAUSE step adds one cycle plus exactly FL_PAUSE cycles. An END step releases the bank at E + 1.

A bank's segment starts in cycle Sb, when ``fl_test[b]`` rises. In a parallel run both banks start at 2. In a series run bank 0 starts at 2 and bank 1 starts in the cycle in which ``fl_test[0]`` falls. The first busy sample is Sb, and E for step 0 is j + 3 with j the first cycle at or after Sb with ``fl_busy`` low, so step 0's first action is at j + 4. A released bank has ``fl_test`` low from the release cycle on. The controller raises done in the cycle in which the last enabled bank is released, or in cycle 1 when no bank is enabled. After a timeout or an abort in a series run, bank 1 is not started if it has not started yet.

Every wait for ``fl_busy`` to fall is bounded by FL_BUSY_TIMEOUT (T). If the samples from the first one considered, k0, through k0 + T - 1 are all high, the bank times out. It takes no further action and keeps ``fl_test`` high, driving nothing, until it sees ``fl_busy`` low in some cycle j, and it is released at j + 3. The other bank of a parallel run is aborted at cycle k0 + T. The run ends with TIMEOUT. A released bank counts as finished from its release cycle, and a timed-out bank from cycle k0 + T + 1, and done rises in the first cycle in which every enabled bank has finished. For example, a bank running alone that times out at k0 + T ends the run at k0 + T + 1, and so does bank 0 of a series run, because bank 1 is then not started. The extra cycle comes from ``ctrl_done`` leaving a flop, because the last busy sample of the timeout reaches the controller through the collar's input register only in cycle k0 + T.

Steps and loops
~~~~~~~~~~~~~~~

=============  ================================================================================================
Step           Actions on each bank
=============  ================================================================================================
ERASE          for each sector from the range's first to its last (or the reverse for down): ERASE_SECTOR at the sector's word 0, then a pulse. With verify, read words 0 to 511 of the sector in ascending order
PROGRAM        for each word of the range in order: with blank check, READ the word and compare it with all ones. Then PROGRAM with the pattern word and a pulse. With verify, READ the word
READ           for each word of the range in order: READ and compare with the pattern word
PAUSE          idle for FL_PAUSE cycles
LOOP           jump back to the target step until the step has jumped its count times, then go on. Its jump counter then returns to 0
END            release the bank. Running past step 15 also ends the program
=============  ================================================================================================

Program verify compares the read with the pattern word. On a mismatch it issues PROGRAM and a pulse again, until the word matches or it has received FL_PULSE_LIMIT[7:0] pulses. A word still wrong after the last pulse is a program-verify failure, and the step moves on to the next word. Erase verify reads the sector for all ones. On the first wrong word it issues ERASE_SECTOR and a pulse again, then resumes reading at that word, until the sector has received FL_PULSE_LIMIT[15:8] pulses. After that every wrong word of the sector is an erase-verify failure, and the reads go on to the end of the sector. A READ step failure is any wrong word.

Blank check makes a PROGRAM step read each word just before programming it, so the step works like the March element (r1, w, r) with verify on, or (r1, w) without it. The word is compared with all ones, the erased value, whatever the step's pattern. The order for each word is the blank-check READ, then PROGRAM and pulse, then the verify READ and any retries, and the next word's blank-check READ follows. In an up step the blank-check read of word i + 1 therefore comes after the program of word i, so a program disturbance from word i on a word that is still erased is seen there, before the program of the disturbed word hides it. A word that fails its blank check is a blank-check failure and is still programmed and verified as usual. The blank-check READ is an ordinary READ under rule 1. It is the step's first action, and each later one takes the place that the next word's PROGRAM has without blank check. Blank check adds no pulse and changes neither the pulse limit nor the endurance counter.

The patterns are all ones, all zeros, checkerboard (0x5555_5555_5555_5555 at even addresses and 0xAAAA_AAAA_AAAA_AAAA at odd ones), its inverse, and the user word. The banks have no scrambling table, so the checkerboard is logical.

The endurance counter of a bank increments when a PROGRAM step completes on that bank and at least one ERASE step has completed on it since the last increment (or since the run started). A typical endurance program is ERASE, PROGRAM all zeros with verify, LOOP back to step 0 n times, END, which leaves the counter at n + 1.

Example: program verify
~~~~~~~~~~~~~~~~~~~~~~~

FL_PROG_PULSE = 4, FL_READ_WAIT = 2, and a bank with A = 2, B = 1, Tsetup = 0, Trec = 3. The word at 0x0040 needs two pulses. Cycles are relative to the first command at c.

=========  ===============================================================
Cycle      Bank ports
=========  ===============================================================
c          PROGRAM 0x0040, wdata = pattern
c+5        pulse high, c+5 to c+8. Busy high c+6 to c+12
c+16       READ 0x0040 (busy first considered at c+11, first low at c+13)
c+18       ``fl_rdata`` compared, mismatch
c+21       PROGRAM 0x0040 again
c+26       pulse high, c+26 to c+29. Busy high c+27 to c+33
c+37       READ 0x0040
c+39       ``fl_rdata`` compared, match
c+42       PROGRAM of the next word
=========  ===============================================================

Example: erase verify
~~~~~~~~~~~~~~~~~~~~~

FL_ERASE_PULSE = 6, FL_READ_WAIT = 2, and a bank with A = 2, B = 2, Tsetup = 2, Trec = 1. In sector 5 the word 0x0A03 is still programmed after the first pulse.

=========  ===============================================================
Cycle      Bank ports
=========  ===============================================================
c          ERASE_SECTOR 0x0A00. Busy high c+2 to c+3
c+7        pulse high, c+7 to c+12. Busy high c+9 to c+15
c+19       READ 0x0A00, then 0x0A01 at c+24, 0x0A02 at c+29
c+34       READ 0x0A03, compared at c+36, mismatch
c+39       ERASE_SECTOR 0x0A00. Busy high c+41 to c+42
c+46       pulse high, c+46 to c+51. Busy high c+48 to c+54
c+58       READ 0x0A03, which now passes, then 0x0A04 at c+63
=========  ===============================================================

Example: blank check
~~~~~~~~~~~~~~~~~~~~

FL_PROG_PULSE = 4, FL_READ_WAIT = 2, and a bank with A = 2, B = 1, Tsetup = 0, Trec = 3 and Tprog = 4. The run enables bank 0 alone, and its program is PROGRAM all zeros up with verify and blank check over FL_RANGE0 = 0x0041_0040 (words 0x0040 and 0x0041), then END. The erased bank has a word-line program disturb fault on bit 5 of word 0x0041, which shares its word line with 0x0040. Cycles are relative to the first command at c, which is cycle 6 of the run.

=========  ===============================================================
Cycle      Bank ports
=========  ===============================================================
c          READ 0x0040, blank check
c+2        ``fl_rdata`` compared with all ones, match
c+5        PROGRAM 0x0040, wdata = 0
c+10       pulse high, c+10 to c+13. Busy high c+11 to c+17. Bit 5 of 0x0041 becomes 0 at c+14
c+21       READ 0x0040, verify (busy first considered at c+16, first low at c+18)
c+23       ``fl_rdata`` compared with the pattern, match
c+26       READ 0x0041, blank check
c+28       ``fl_rdata`` compared with all ones, mismatch in bit 5
c+31       PROGRAM 0x0041, wdata = 0
c+36       pulse high, c+36 to c+39. Busy high c+37 to c+43
c+47       READ 0x0041, verify
c+49       ``fl_rdata`` compared with the pattern, match
c+53       END releases the bank, and done rises
=========  ===============================================================

The run ends with FAIL at cycle 59, FL_FAIL_COUNT = 1 and FL_PROG_PULSES[0] = 2. Log entry 0 holds cycle 34 (c+28), step 0, bank 0, kind 3, address 0x0041, failing bits 0x0000_0000_0000_0020 and read data 0xFFFF_FFFF_FFFF_FFDF. Without blank check, and with a READ all ones step before the PROGRAM step, the same bank passes, because every word is still erased when the READ step reads it and the program of 0x0041 writes the disturbed bit to 0 anyway.

Abort
~~~~~

When the controller sees abort in cycle a, no action later than a + 1 is issued. A pulse that is high at a + 1 is low from a + 2. The bank then waits for busy under rules 3 and 2 and the timeout, and it is released at j + 3. A bank that is reading, pausing or between steps when the abort arrives has nothing to wait for and is released at a + 2. A bank that saw ``fl_busy`` low in cycle j, but whose action due in j + 3 falls after a + 1, is released at j + 3. The run reports ABORTED, and also sets the bank's timeout flag if the wait timed out. For example, an abort at a = 150 during a sector erase pulse that rose at p = 100, on a bank with B = 2 and Trec = 1, leaves the pulse high for cycles 100 to 151. Busy is high from 102 to 154 and is considered from 154, so the bank is released at 158. If the pulse rises at a + 1 it lasts one cycle. Busy rises by a + 3 and sampling starts at a + 4, so the bank is released only after that busy has fallen and no action can meet a busy bank. The aborted erase has no effect in the model, because its pulse is shorter than Terase.

Failure log
~~~~~~~~~~~

The first four failures of a run, in order of the cycle in which their data was compared (bank 0 first on a tie), are kept in the log. Every failure, logged or not, increments FL_FAIL_COUNT, and a fifth sets FL_STATUS[8].

=========  ========================================================================================
Log word   Contents
=========  ========================================================================================
0          cycle of the compared ``fl_rdata``, bits 31:0
1          [15:0] cycle bits 47:32, [19:16] step, [20] bank, [22:21] kind: 0 READ, 1 program verify, 2 erase verify, 3 blank check
2          [15:0] word address
3, 4       failing bits 31:0 and 63:32 (read XOR expected)
5, 6       read data 31:0 and 63:32
7          0
=========  ========================================================================================

Step encoding
~~~~~~~~~~~~~

=========  ==========  ===================================================================================
Bits       Field       Meaning
=========  ==========  ===================================================================================
[2:0]      op          0 END, 1 ERASE, 2 PROGRAM, 3 READ, 4 PAUSE, 5 LOOP. 6 and 7 reserved
[5:3]      pattern     0 all ones, 1 all zeros, 2 checkerboard, 3 inverse checkerboard, 4 user word. 5 to 7 reserved
[6]        range       0 FL_RANGE0, 1 FL_RANGE1
[7]        direction   0 up, 1 down
[8]        verify      program or erase verify on
[9]        blank       blank check before each program, PROGRAM steps only
[11:10]    (zero)
[15:12]    target      LOOP target step, lower than the LOOP step's own index
[31:16]    count       LOOP jumps
=========  ==========  ===================================================================================

Flash registers
~~~~~~~~~~~~~~~

All writable registers are configuration registers. A write while the scheduler is not idle, a write to a read-only register, and any access to an unlisted offset of 0x5000 to 0x5FFF complete with error and no effect. ``rst_n`` returns every register to its reset value and releases both banks at once, cutting a pulse in progress.

=============  ===================  ======  ===========  ==================================================
Offset         Register             Access  Reset        Contents
=============  ===================  ======  ===========  ==================================================
0x5000         FL_CTRL              RW      0x3          [0] bank 0 enable, [1] bank 1 enable, [2] series (1) or parallel (0)
0x5004         FL_PROG_PULSE        RW      4500         [23:0] program pulse in cycles
0x5008         FL_ERASE_PULSE       RW      450000       [23:0] erase pulse in cycles
0x500C         FL_READ_WAIT         RW      12           [23:0] read wait in cycles
0x5010         FL_PAUSE             RW      0            [23:0] pause in cycles
0x5014         FL_BUSY_TIMEOUT      RW      0xFFFFFF     [23:0] busy timeout in cycles
0x5018         FL_PULSE_LIMIT       RW      0x1008       [7:0] program pulses per word, [15:8] erase pulses per sector
0x501C         FL_USER_LOW          RW      0            user word bits 31:0
0x5020         FL_USER_HIGH         RW      0            user word bits 63:32
0x5024         FL_RANGE0            RW      0xFFFF0000   [15:0] first word, [31:16] last word
0x5028         FL_RANGE1            RW      0xFFFF0000   as FL_RANGE0
0x5040 + 4i    FL_STEP[i]           RW      0            step i, i = 0 to 15
0x5080         FL_STATUS            RO      0            [3:0] result, [4] running, [5] done, [8] log overflow
0x5084         FL_FAIL_COUNT        RO      0            failures in this run, saturating
0x5088         FL_CYCLE_LOW         RO      0            cycle count, bits 31:0 (final value after the run)
0x508C         FL_CYCLE_HIGH        RO      0            [15:0] bits 47:32
0x5090 + 16b   FL_BANK_STATUS[b]    RO      0            [0] failed, [1] timed out, [2] aborted, [3] released, [7:4] current step
0x5094 + 16b   FL_ENDURANCE[b]      RO      0            completed erase and program cycles
0x5098 + 16b   FL_PROG_PULSES[b]    RO      0            program pulses issued, saturating
0x509C + 16b   FL_ERASE_PULSES[b]   RO      0            erase pulses issued, saturating
0x5100 + 32n   FL_LOG[n]            RO      0            log entry n (0 to 3), words 0 to 7
=============  ===================  ======  ===========  ==================================================

Every run start clears FL_STATUS, the counts, the bank status and the log.

============  ============  ===================================================================
Result code   Name          Meaning
============  ============  ===================================================================
0             IDLE          no run since reset
1             RUNNING
2             PASS          every enabled bank finished with no failure. Also a run with no bank enabled
3             FAIL          at least one failure was found
4             TIMEOUT       a busy wait timed out (overrides FAIL)
5             ABORTED       the run was aborted (overrides TIMEOUT and FAIL)
6             CONFIG_ERROR  the run was rejected at start with no port activity
============  ============  ===================================================================

A start finds CONFIG_ERROR when FL_PROG_PULSE, FL_ERASE_PULSE, FL_READ_WAIT, FL_BUSY_TIMEOUT or either pulse limit is 0, or when one of the steps up to and including the first END (all 16 if there is no END) has a reserved op or pattern, a LOOP target not below its own index, a range whose first word is above its last, or blank check set with an op other than PROGRAM.

Run details
~~~~~~~~~~~

The rules above leave a few cases open. The controller settles them as follows.

A PAUSE or LOOP step takes its entry cycle and one more, plus FL_PAUSE for a PAUSE, and the step after it takes its own entry cycle. For example, with FL_READ_WAIT = 2, the program READ, PAUSE, READ issues its second READ 8 + FL_PAUSE cycles after the first, and READ, LOOP, READ issues it 8 cycles after the first.

An ERASE step walks the sectors from the sector of the range's first word to the sector of its last word. The pattern and range checks of CONFIG_ERROR apply only to steps that use them, which are PROGRAM and READ for the pattern and ERASE, PROGRAM and READ for the range. CONFIG_ERROR is found before the bank enables are looked at, so a rejected run with no bank enabled still reports CONFIG_ERROR. Both end with done in cycle 1.

Running past step 15 releases the bank at E + 1, as an END step would. A series run with bank 0 disabled starts bank 1 in cycle 2.

A read is compared only if its data cycle c + RW is before the abort cycle a. A read still waiting for its data is dropped and cannot add to the log.

When a bank times out in a parallel run, the other bank is aborted as if the scheduler had aborted it, and its FL_BANK_STATUS aborted flag is set, but the result stays TIMEOUT. A bank still held after a timeout when the next run starts stays held until it sees busy low. If the new run enables it, its segment starts with ``fl_test`` already high and the first busy sample is taken in cycle 2 as usual.

A held bank 1 of a series run starts in the cycle in which ``fl_test[0]`` falls, like any bank 1. An abort or a timeout before that cycle therefore leaves it in its hold, with no command, no flag and no part in done. If it sees busy low while bank 0 is still running, it is released then and starts its own segment at the hand-over as usual. A release counts towards done and sets the released flag only inside a segment that the run has started, so a bank that the run never starts keeps FL_BANK_STATUS at 0.

``ctrl_done``, ``ctrl_fail`` and ``ctrl_error`` leave flops. An abort seen in a cycle before the one in which done rises makes the result ABORTED, and an abort seen in the done cycle or later has no effect on the run.

An abort in cycle a reaches only the banks that are still running, which are those that have started, are not released by cycle a + 1 and have not timed out before a. Each of them sets its FL_BANK_STATUS aborted flag, also a bank that times out in cycle a itself. A bank released by a + 1 keeps its own release cycle, and a bank that timed out before a goes on waiting for busy low as after any timeout. Neither of them sets the aborted flag, although the result is ABORTED all the same when the abort comes before done. For example, with FL_READ_WAIT = 2, a program of one READ and END on bank 0 releases the bank at cycle 12. An abort at 11 leaves the release at 12 and the aborted flag clear, and an abort at 10 also gives a release at 12 but sets the flag.

The registers report these values.

==================  ============================================================================
Register or field   Value
==================  ============================================================================
FL_CYCLE            cycle in which done rose, counted from the start cycle 0
log word 0 and 1    data cycle c + RW of the failing read, counted the same way
current step        index of the step in progress. After END it is the END step, and 15 after running past step 15. An aborted bank enters no step after a + 1, so it keeps the index of the last step it entered
endurance, pulses   saturate at 0xFFFFFFFF
``ctrl_fail``       1 for every result other than PASS
``ctrl_error``      1 for TIMEOUT and ABORTED only
==================  ============================================================================

Scheduler interface
~~~~~~~~~~~~~~~~~~~

The flash controller is the scheduler's controller 4. It reports pass for PASS and fail for every other final result, so a timed-out, aborted or rejected run raises ``bist_fail``. Its power demand uses the weights of collars 64 (bank 0) and 65 (bank 1) and covers every bank that can be in test during its run, including a bank still held after an earlier timeout. In a parallel run it is the sum of the weights of the banks that are enabled or held, and in a series run the larger weight of the enabled banks, or that sum when a bank is held. A run with no bank enabled and none held has demand 0. A held bank is charged to the budget by the scheduler in every launch decision that the flash controller's demand does not cover (see `Held flash banks`_).

Protocol models
---------------

Two Murphi models, run by ``make model``, fixed the rules of the register-access
crossing and of the issue credits before their RTL was written. What they
found is below, and each counterexample has a directed test in the test plan.

Register-access crossing model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``model/regaccess.m`` checks the register-access handshake and the status snapshot between TCK and ``clk``. Every rule is one edge of one clock and the two clocks interleave freely, so a stopped TCK is simply a run of ``clk`` rules with no TCK rule between them. Each synchronizer is two flops, and at every edge the first flop can keep its old value while its input differs, which gives any finite delay in either clock. A reset pulse of any length is an assert rule and a release rule with any number of edges between them, including none.

The model fixed these rules:

* The handshake is a plain four-phase level handshake. ``req`` rises only when ``req`` and the TCK side's view of ``ack`` are both low, and falls only after that view has been seen high. ``ack`` rises only on a high view of ``req`` and falls only on a low view.
* Neither one-sided reset touches the handshake. ``trst_n`` and Test-Logic-Reset leave ``req`` alone and only mark the outstanding access unwanted, so its result is discarded when its ``ack`` arrives. ``rst_n`` clears ``armed`` and leaves ``ack``, the result register, the snapshot register and both ``req`` synchronizers alone. ``ack`` and the synchronizers reset on ``por_n`` only, and the result and snapshot registers have no reset (counterexample 4).
* The ``clk`` side performs an access only when it is armed and out of reset. A high view of ``req`` while it is unarmed or in reset is answered with ``ack`` and the error bit, and the result data are left unchanged. The error bit is the only result flop that can change while the TCK side may be sampling, and a single bit is safe to sample.
* The TCK side does not end an access on its own when it sees the ``clk`` side's reset. The access ends through the handshake, and the unarmed rule gives it its error. The model gives the TCK side no view of ``rst_n`` at all, so nothing depends on seeing the pulse.
* A Capture-DR reports busy when a request is held, ``req`` is high, or the view of ``ack`` is high. A scan whose Capture-DR saw busy issues nothing at its Update-DR, even if the handshake has gone idle by then.
* An Update-DR only holds its request. The request commits when the TAP next enters Run-Test/Idle, Capture-DR or Capture-IR, and ``req`` rises once the handshake is idle. Test-Logic-Reset discards a held request, committed or not, that has not raised ``req``.
* The snapshot channel samples both summary bits into the snapshot register in the same ``clk`` cycle that raises ``ack``, and the TCK side copies the register when it sees that ``ack``.
* At power-up ``req`` may come up high if TCK did not run during ``por_n``. The ``clk`` side comes out of ``por_n`` unarmed with its view of ``req`` settled, so it answers that level with an error and the TCK side lowers it.

The model checks that an access is performed at most once, only while issued or abandoned (never after it was reported failed), and never from a scan that captured busy or from a scan reset through Update-DR. A success reported to the TCK side must belong to an access that was performed. The request register must not change while the ``clk`` side's view of ``req`` is high, and the result and snapshot registers must not change while the TCK side's view of their ``ack`` is high, because any of these would be sampled as a mix of two values. A snapshot with done set and fail clear is an error. Two liveness properties use a ``resets stop`` rule that turns off both resets for good. From every reachable state after it, a state with no access outstanding and a state where a snapshot is about to be taken can both be reached. Rumur's default deadlock check is on as well.

Three accesses are scanned in all (``ACCESSES``), and the summary word only goes from clear to done and fail together. The model leaves out APB and the arbiter, register decoding (so an access never fails on its own), multi-bit data beyond an identity tag, the TAP path lengths between the abstract events, and ``por_n`` after start-up. The run explores 745,080 states and fires 7,660,776 rules in about 8 s on one core, using 34 MB.

Counterexamples on the register-access crossing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of these was found by running the model with the original rule in place. Each should become a directed test.

1. ``rst_n`` clears ``ack``, so one request gets two acknowledges and a later access is performed after it was reported failed. Scan A is issued and performed, and ``ack`` rises. ``rst_n`` asserts and clears ``ack``. The ``clk`` side still sees ``req`` high, so it raises ``ack`` again with the error bit. The TCK side takes the first ``ack``, reports A with the error bit that the second answer set, lowers ``req`` and waits for ``ack`` low. A second ``rst_n`` pulse clears ``ack`` again before the ``clk`` side sees ``req`` low, the TCK side sees ``ack`` low and goes idle, and scan C is issued. The ``clk`` side, still seeing the old high ``req``, raises ``ack`` once more, and the TCK side takes it as C's result with error and lowers ``req``. The ``clk`` side then sees ``req`` low, arms, sees C's high level and performs C after C was reported failed, so software retries C and it runs twice. Fix: ``rst_n`` does not reset ``ack``. The same trace on the snapshot channel re-samples the snapshot register while the TCK side is copying it.
2. Test-Logic-Reset lowers ``req``, so an abandoned request is performed while the request register is free. Scan A is updated and commits at Run-Test/Idle, and ``req`` rises. The ``clk`` side's first synchronizer flop takes the high level. Test-Logic-Reset lowers ``req``. The TCK side's view of ``ack`` is low, so it is idle. The ``clk`` side then sees ``req`` high, is armed and performs A, while the next scan's Update-DR is free to rewrite the request register in the same cycle. That access's own result can also be taken from A's acknowledge. Fix: the TCK-side reset leaves ``req`` alone and the handshake runs to completion with the result discarded.
3. ``rst_n`` resets the ``req`` synchronizer, so a stranded request runs again. ``req`` is high and the ``clk`` side has already answered it (or, as the model found first, ``req`` came up high at power-up). ``rst_n`` clears the synchronizer, the ``clk`` side sees ``req`` low and arms, and the synchronizer then shows the unchanged high level, so the access is performed a second time. Fix: the synchronizers carry no ``rst_n``.
4. ``rst_n`` clears the snapshot register. A failing run ends and a snapshot with done and fail set crosses, and the TCK side's view of the snapshot ``ack`` goes high. ``rst_n`` clears the snapshot register while the TCK side copies it, and the copy can hold done from one value and fail from the other. Fix: the snapshot and result registers carry no reset.
5. Update-DR raises ``req`` at once, so a TMS reset from Shift-DR runs the access. With TMS held high from Shift-DR the TAP passes Exit1-DR, Update-DR, Select-DR-Scan, Select-IR-Scan and Test-Logic-Reset. The access is issued at Update-DR and performed before the reset. Fix: the request is held until Run-Test/Idle, Capture-DR or Capture-IR.
6. Update-DR rechecks busy instead of using the captured busy. Scan A is issued. Scan B's Capture-DR sees busy, A then completes, and B's Update-DR finds the handshake idle and issues B. Software, having read busy from B's scan, rescans B and it runs twice. Fix: a scan whose Capture-DR saw busy issues nothing.

Issue-credit model
~~~~~~~~~~~~~~~~~~

``model/credit.m`` runs the sequencer, the issue-to-capture pipeline and the datalog buffer cycle by cycle. One rule is one ``clk`` cycle. In it the capture takes the result that has reached the end of the pipeline, the pipeline advances, the sequencer reserves credits at an address boundary, and at most one operation issues, with the choice of whether it fails. Software pops the head record and reads it without effect in separate rules that can fire between any two cycles. A pass ends when every operation has issued, the pipeline is empty and the buffer has been drained. A pass under the drop policy that dropped a record is followed by a second run with the same failures.

The model fixed these rules:

* Every operation of an address group is a loggable read. Before the first operation of a group issues, the sequencer takes one credit for every operation of the group at once. With too few credits it stalls at the boundary, and the test cycle does not advance.
* An operation issued in cycle c reaches the capture in cycle c + latency. A passing result returns its credit in that cycle, before that cycle's reservation. A failing result pushes a record into space already reserved, and its credit returns when the record is popped.
* Under the drop policy the sequencer ignores credits. A failing result with no free record is dropped, and every later failing result of the pass is dropped too. The count of dropped results is kept.
* Resume suppresses every result whose test cycle is at or below the test cycle of run 1's last pushed record. Suppressed results are treated as passing, so under the stall policy their credit returns at once.
* ``rst_n`` in mid-run empties the pipeline and the buffer and restarts the pass, and no record of the old run survives.

The model checks that popped records come out in strictly increasing test-cycle order with no failing result skipped between two of them, that a pass without drops ends with every failing result logged, and that run 1 followed by a run 2 without drops logs every failing result exactly once. Under the stall policy it checks that a failing result always finds reserved space, that credits stay in range (so never go negative), that nothing is dropped, and that credits + reserved but unissued operations + operations in flight + occupancy = depth in every state. The liveness property says a pass can always finish, and the default deadlock check shows that a sequencer stalled on a full buffer is never stuck while a pop is possible.

A fault-free run never stalls exactly when depth >= latency + group size - 1, with latency counted from the issue cycle to the capture cycle as above. The model checks this as an error on any stall before the first failure whenever the bound holds. Lowering the depth by one made it stall. The results of those runs are below.

========  =======  =====  ===========================
Depth     Latency  Group  Fault-free run
========  =======  =====  ===========================
3         2        2      never stalls
2         2        2      stalls
3         3        2      stalls
4         3        2      never stalls
4         2        3      never stalls
========  =======  =====  ===========================

The plan's depth of deepest latency + 8 + 2 for groups of 8 reads is therefore 3 records above the bound. The depth must be at least the group size, or a stall never ends.

The checked size is depth 3, latency 2, groups of 2 reads and 3 addresses, with every subset of failing reads and every pair of policies for the two runs. It explores 3,874 states and fires 15,462 rules in 0.01 s. Depth 4, latency 3 and 4 addresses gives 26,496 states, also well under a second. The model leaves out operations that are not loggable (writes and reads without compare), more than one memory type and so more than one latency, the syndrome table, the record contents apart from the test cycle, and a resume after a resume.

Counterexamples on the issue-credit pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

1. Dropping only while the buffer is full leaves a gap that resume cannot fill. Under the drop policy the reads at cycles 0 to 4 fail and the read at cycle 5 passes. Cycles 0, 1 and 2 fill the buffer and cycle 3 is dropped. Software pops cycle 0, and cycle 4 is pushed into the freed record. The log then reads 0, 1, 2, 4, and a resume from cycle 4 never logs cycle 3. Fix: after the first drop every later failing result of the pass is dropped.
2. Resume that suppresses only results strictly below the resume cycle logs the resume cycle twice. Run 1 logs up to cycle c and then drops. Run 2 suppresses up to c - 1 and pushes the record for c again. Fix: suppress up to and including the resume cycle.
3. A passing result that keeps its credit until a pop stalls a fault-free run at its second address, because no pop ever comes. Fix: a passing result returns its credit in its capture cycle.

Internal interfaces
-------------------

These interfaces are not visible at the ports. They are fixed here because
neighbouring units are built against them.

Register port
~~~~~~~~~~~~~

The arbiter reaches each window through a register port. A request is a
one-cycle pulse, and the window answers with a one-cycle ``done`` at least one
cycle later. Only one access is outstanding in the whole space.

================ ======= ===== ================================================
Signal           From    Width Meaning
================ ======= ===== ================================================
s_reg_valid      arbiter 1     request pulse
s_reg_write      arbiter 1
s_reg_addr       arbiter 12    byte offset within the window
s_reg_wdata      arbiter 32
s_reg_done       window  1     answer pulse
s_reg_error      window  1     valid with ``done``
s_reg_rdata      window  32    valid with ``done``; 0 for a write
================ ======= ===== ================================================

Controller port
~~~~~~~~~~~~~~~

================= ========== ===== ============================================
Signal            From       Width Meaning
================= ========== ===== ============================================
ctrl_start        scheduler  1     pulse: start a run
ctrl_abort        scheduler  1     pulse: abort the run
cfg_locked        scheduler  1     the scheduler is busy; locked registers
                                   refuse writes
ctrl_busy         controller 1     running
ctrl_done         controller 1     pulse in the cycle the run ends
ctrl_fail         controller 1     a memory failed; valid with ``done`` and
                                   held until the next start
ctrl_error        controller 1     aborted or timed out; as ``ctrl_fail``
seq_collar_enable sequencer  16    ``COLLAR_EN``, for the demand; 18 bits in
                                   group 2 in release 1.3
seq_sequential    sequencer  1     the run will be sequential
flash_bank_enable flash      2     enabled banks, for the demand
flash_parallel    flash      1     the banks run in parallel
================= ========== ===== ============================================

``ctrl_start`` and ``ctrl_abort`` leave flops in the scheduler. The scheduler
registers ``ctrl_done``, ``ctrl_fail`` and ``ctrl_error`` once on entry and
acts on an end one cycle after ``ctrl_done``, so ``ctrl_fail`` and
``ctrl_error`` must be valid in the ``ctrl_done`` cycle. It also registers
``seq_collar_enable``, ``seq_sequential``, ``flash_bank_enable`` and
``flash_parallel`` every cycle and sums the weights in W + 1 from the values
of W. These inputs change only through register writes of the controllers'
windows, and the register port carries no other access in the cycle of the
start write, so they are stable from W on.

Test bus
~~~~~~~~

Every signal leaves a flop in the sequencer. Per-cycle fields describe the
operation in the issue register (cycle 0). Per-run fields are stable from
``run_start`` to the end of the run, and per-pass fields through the pass
until ``pass_end``.

=============== ===== ======== ===================================================
Signal          Width Changes  Meaning
=============== ===== ======== ===================================================
tb_valid        1     cycle    an operation is issued
tb_write        1     cycle    1 write, 0 read
tb_compare      1     cycle    compare the read
tb_masked       1     cycle    masked write or masked read (in a search element,
                               a don't-care write or a walking-key search)
tb_bank         2     cycle    physical bank
tb_row          10    cycle    physical row
tb_col          3     cycle    physical column
tb_background   3     cycle    background select
tb_polarity     1     cycle    element polarity XOR the operation's data value
tb_element      5     cycle
tb_operation    3     cycle
tb_repeat       4     cycle
tb_first        1     cycle    the read is the first operation at its address in
                               its element and repeat of a transparent run;
                               valid with ``tb_valid``
tb_sigcheck     1     cycle    signature check of a transparent test pass; comes
                               with ``tb_valid`` low and is not an operation
tb_grade        1     cycle    grade the first read's base in a transparent ECC
                               run (see `Transparent ECC runs`_); only with
                               ``tb_first``
tb_search       1     cycle    release 1.3: the operation belongs to a search
                               element
tb_dont_care    1     cycle    release 1.3: a hit search uses the don't-care key
tb_later        1     cycle    release 1.3: ``later_match`` of the element
run_start       1     pulse    cycle S + 1 of a run (see `Pass timing`_), in
                               which enabled collars clear their status
collar_test     c     run      collars in test mode (enabled and valid)
collar_invalid  c     run      enabled collars for which the test is invalid
collar_active   c     pass     collars that execute this pass's operations
run_transparent 1     run      ``RUN_CFG.transparent`` of the run
run_ecc         1     run      ``RUN_CFG.ecc`` of the run
pass_predict    1     pass     the pass is a prediction pass
pass_end        1     pulse    cycle after the pass's last fail return register;
                               active collars set done and pass
user_bg_a       W     run      ``USER_BG_A``
user_bg_b       W     run      ``USER_BG_B``
user_mask       W     run      ``USER_MASK``
=============== ===== ======== ===================================================

``W`` is the group's widest word and ``c`` its collar count, 16, or 18 in
group 2 in release 1.3. Coordinates are right-aligned at the pass's type, and
a collar uses only its own low bits. A collar acts on an operation
when ``tb_valid`` and its ``collar_active`` bit are set, and on a signature
check when ``tb_sigcheck`` and its ``collar_active`` bit are set. In a
transparent run ``tb_compare`` is 0 in the prediction pass and on every first
read, and the other fields of a signature check slot hold their last values.

Fail return
~~~~~~~~~~~

Each collar drives ``fail_flag`` and ``fail_bits[W-1:0]`` from its compare
register (cycle ``3 + I + O``), both 0 when no compare is made. For a
signature check the compare register holds ``fail_flag`` high when SIGNATURE
differs from PREDICTION, and ``fail_bits`` at 0. Beside them each collar
drives ``fail_uncorrectable`` from the same register, as `Fail lines`_
gives. The group ORs them over its collars into the sequencer's fail return
register (cycle ``4 + I + O``), and passes each collar's ``fail_flag`` and
``fail_uncorrectable`` to the sequencer for the maps and the status. Only one type runs at a time, so the OR always combines
results of one issue cycle.

Datalog credits
~~~~~~~~~~~~~~~

The sequencer holds the credit counter, loaded with the buffer depth at
``run_start``. It takes the credits of an address's whole group of loggable
operations in the cycle it issues the group's first operation, and stalls at
the address boundary when the counter is lower. The diagnosis capture returns
credits on ``credit_return[1:0]`` (0 to 2 a cycle: a passing loggable result
and a pop can meet in one cycle). The sequencer exports its shadow of every
issued operation at the fail return register: ``shadow_valid``,
``shadow_loggable``, ``shadow_cycle[33:0]``, the element, operation and repeat
indices, the read index of `March syndromes`_ (``shadow_read_index[7:0]``) and
the physical coordinate.

The sequencer raises ``credit_stall`` in every stall cycle. The capture holds
RESUME_CFG and DLOG_STATUS, so it drives ``resume_collar[3:0]`` (``[4:0]`` in
release 1.3) into the pass control and ``log_overflow`` into ``SEQ_STATUS``. The syndrome table drives
``syn_overflow`` (SYN_STATUS[8]) into ``SEQ_STATUS`` the same way.

Run flags
~~~~~~~~~

The sequencer exports the run's mode to the diagnosis capture and the
analysers. Every flag is taken from ``RUN_CFG`` and the program at
``run_start`` and holds until the next ``run_start``.

=============== ===== ==================================================
Signal          Width Meaning
=============== ===== ==================================================
run_logging     1     the program has a diagnosis element and the run is
                      not transparent
run_drop        1     ``RUN_CFG[3]``, the drop policy
run_bitmap      1     ``RUN_CFG[4]``
run_resume      1     ``RUN_CFG[5]`` and ``run_logging``
run_analysis    1     ``RUN_CFG[7]``, not a resume run and not transparent
run_apply_end   1     ``RUN_CFG[6]``, not a logging run and not transparent
analysis_busy   c     into the sequencer: the collar's analyser is busy,
                      0 for a collar without one
=============== ===== ==================================================

Each analyser drives its bit of ``analysis_busy`` combinationally from
``pass_end`` of its own pass, so the sequencer sees it in the cycle it would
otherwise raise ``ctrl_done``. The sequencer registers the collars to which
its analysed passes gave a ``pass_end`` since ``run_start``, and only their
bits hold the run. A run that ends normally raises ``ctrl_done`` in the first
cycle in which it is over and none of those bits is high. An aborted run ends
in a + 5 + I + O whatever the analysers do, and a walk still running then
finishes after ``ctrl_done``.

Analyser feed
~~~~~~~~~~~~~

An analyser takes its collar's ``fail_flag`` and ``fail_bits`` from the
compare register (cycle ``3 + I + O``). The physical bank and row of the same
read come from the sequencer's shadow one cycle later, at the fail return
register, which is where the analyser's first stage is registered. Only one
type runs in a pass, so the shadow's coordinate is right for every active
collar. The repair register cannot change during a run, so the analyser takes
its applied spares at ``run_start``.

Repair events
~~~~~~~~~~~~~

Each repair register drives a one-cycle ``repair_written`` pulse whenever it
is loaded (APPLY, apply-at-end, CLEAR, a LOAD update or a RESOURCE write). The
diagnosis capture of the collar's group takes these pulses, one per collar,
for the change tracking behind DLOG_STATUS[12]. Collars without a repair
register never pulse.

Collar ring
~~~~~~~~~~~

The ring master drives ``ring_cmd[1:0]`` (0 idle, 1 capture, 2 shift, 3
update) and ``ring_reg[2:0]`` to every collar of its group from flops. Serial
data runs from the master's ``ring_si`` through collars 0 to 15 (0 to 17 in
group 2 in release 1.3) and back on ``ring_so``, one bit a cycle while
``ring_cmd`` is shift, because every stage on the chain is a flop.

Each collar's segment holds a select stage followed by a data path. The data
path is the addressed register's shift stage when the collar's SELECT holding
bit is 1 and ``ring_reg`` is 1 to 7, and the one-bit BYPASS stage otherwise.
Bits leave least significant first.

========= =====================================================================
Command   Action in every collar
========= =====================================================================
capture   select stage takes the SELECT holding bit; data path takes the
          addressed register (BYPASS takes 0)
shift     select stage takes ``si``; the data path shifts toward ``so`` and its
          top bit takes the select stage; ``so`` is the data path's bit 0
update    SELECT holding bit takes the select stage; if the holding bit was 1
          before this update and ``ring_reg`` is writable, the register takes
          the data path, unless the collar is in test mode and the register
          is not SELECT
========= =====================================================================

Register lengths are fixed for every collar (STATUS 16, EXEC_STATUS 64,
DIAGNOSIS 64, SIGNATURE 32, RESOURCE 64, PREDICTION 32, ECC 64), so the chain length follows from the
SELECT pattern alone. One access of collar ``j`` takes two scans. The first,
with ``ring_reg`` 0, shifts 32 bits that leave only collar ``j``'s SELECT set
(36 bits in group 2 in release 1.3). The second, with the addressed register,
captures and shifts ``16 + n + 15`` bits (``18 + n + 17``), and is followed by
an update only for a write.

Groups of fewer collars
~~~~~~~~~~~~~~~~~~~~~~~

The sequencer, its ring master and the RAM group are built for a collar count
``c`` from 1 to 16, and up to 18 for group 2 in release 1.3. Every group of the
product has 16 collars, except group 2 with 18 in release 1.3, and a group of
one collar is the dedicated case of the ring. A group of ``c`` collars holds
collars 0 to ``c - 1`` of its row in the inventory, so a dedicated collar of
group 0 is a type A memory.

The ring runs from ``ring_si`` through collars 0 to ``c - 1`` and back on
``ring_so``. The first scan of an access shifts ``2c`` bits and the second
``c + n + c - 1``, which for a dedicated collar is 2 and ``n + 1``.
The collar index of ``RING_CTRL`` keeps its width (four bits, five with
``collar_high`` in release 1.3) and takes the values 0 to ``c - 1``.
A start that names collar ``c`` or above completes with an error, as
`Ring window`_ gives for a collar the group does not have.

Bits ``c`` and above of ``COLLAR_EN`` read as 0 and ignore writes, and
``COLLAR_EN`` resets with its ``c`` low bits set. The same bits of
``DONE_MAP``, ``FAIL_MAP``, ``INVALID_MAP`` and ``seq_collar_enable`` are 0.
``RUN_CFG`` keeps every field, and a resume run that names collar ``c`` or
above runs no pass. With one collar a parallel and a sequential run make the
same single pass of the collar's type, and ``SEQ_STATUS.collar`` and the
record's collar field read 0. The per-collar signals of the test bus and the
fail return (``collar_test``, ``collar_invalid``, ``collar_active`` and the
compare results) are ``c`` bits wide. The abort timing and the datalog depth
follow the deepest type of the group's whole row, so they do not depend on
``c``. That is the type of collar 0, except in group 2 of release 1.3, where
type H of collars 16 and 17 is the deepest.
