===================================
Arnsberg-FW interface specification
===================================

Overview
========

Arnsberg-FW (top module ``arn_firewall``) is an ingress security firewall for
four ports of a load-store scale-up link. Each port takes 128-byte request
flits from its link layer, checks every request header against the port's
source and partition identity and a shared table of 128 address regions, and
passes permitted requests to its own AXI5 manager. A port can translate the
addresses of its requests through a shared table of 64 windows before the
region check, and the AXI5 manager then carries the translated address. Denied
and malformed
requests never reach AXI. They are answered inside the block with a POISON or
FAULT response and recorded in a shared violation log. Fabric responses and
local responses leave on the port's response link, in request order on every
ordered stream.

Software configures the regions, the windows and the port identities through
an APB4 slave. It writes a shadow bank and then commits it. The committed table
governs new requests at once, while requests checked under older tables
drain.

The block runs on one clock (``clk``, 480 MHz) with one synchronous
active-low reset (``rst_n``). Each port checks up to two headers per cycle and
carries one flit per cycle in each direction. The four ports are independent
except for the shared region table, violation log and registers.

::

             +----------------------- arn_firewall, one pipeline per port ------------------------+
  rx_flit -->| receive --> header unpack --> address --> identity and --> request --> AXI5 bridge |--> AR, AW, W
  credits <--| buffer      and malformed     translation  region check     tracking               |<-- R, B
             |    |                                |                           |                  |
             |    +----------------- write data ------------------------------>+                  |
             |                                     |                           |                  |
  tx_flit <--| response merger <--- POISON, FAULT -+ <-- fabric responses -----+                  |
             |                                                                                    |
             | shared: region and window table (shadow, active, epoch), violation log, registers, |
             |         statistics, interrupt                                                      |<-> APB4, irq
             +------------------------------------------------------------------------------------+

Parameters
==========

The sizes below are parameters of ``arn_firewall``. ``NumPorts`` is fixed at
4. The formal proofs run at 8 regions, 4 windows and 8 tags, so every size must
also work at small values.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Parameter
     - Default
     - Meaning
   * - ``NumRegions``
     - 128
     - Regions in each bank of the region table
   * - ``NumWindows``
     - 64
     - Translation windows in each bank of the region table (2 to 64)
   * - ``NumTags``
     - 1024
     - Permitted requests outstanding per port, and the AXI ID space
       (``TagW`` = log2 ``NumTags`` ID bits)
   * - ``NumRegulators``
     - 16
     - Bandwidth regulators per port (1 to 16)
   * - ``NumFaultSlots``
     - 2048
     - Denied, malformed or refused requests awaiting their response per port
   * - ``NumReadLines``
     - 1024
     - 128-byte lines of read data held per port
   * - ``NumOrderSets``
     - 256
     - Sets of the per-port order-list table
   * - ``NumOrderWays``
     - 8
     - Ways per set, the number of keys one set can hold at once
   * - ``NumOrderOverflow``
     - 32
     - Overflow entries of the per-port order-list table, shared by all sets
   * - ``RxDepth``
     - 64
     - Receive buffer entries per port, and the link credits
   * - ``WdbDepth``
     - 64
     - Write data buffer entries per port
   * - ``DqDepth``
     - 16
     - Decision queue entries per port

The violation log holds 2,048 entries and is not a module parameter.

Storage
-------

The arrays of each port are listed below at the default sizes. When you
define ``ARN_ASAP7_MACROS``, every array of more than 4,096 bits is placed in
ASAP7 register files (``fakeregfile_128x64`` or ``fakeregfile_64x64``, one
write and one read port, 64 bits wide), and every smaller array is built from
flops. Entries of 32 bits or less are packed into the 64-bit words, a power of
two per word, and written through the register file bit mask.

.. list-table::
   :header-rows: 1
   :widths: 24 22 26 16 12

   * - Structure
     - Unit
     - Entries x bits
     - ASAP7 per port
     - Bits per port
   * - Receive buffer
     - ``arn_flit_rx``
     - 64 x 1,025
     - 17 x 64x64
     - 65,600
   * - Write data buffer
     - ``arn_bridge_wdata``
     - 64 x 1,024
     - 16 x 64x64
     - 65,536
   * - Read address queue, back store
     - ``arn_bridge_addr_queue``
     - 2 banks of 512 x 115
     - 16 x 128x64
     - 117,760
   * - Write address queue, back store
     - ``arn_bridge_addr_queue``
     - 2 banks of 512 x 124
     - 16 x 128x64
     - 126,976
   * - Read data buffer
     - ``arn_merger_flit_packer``
     - 1,024 x 1,024
     - 128 x 128x64
     - 1,048,576
   * - Slot context
     - ``arn_merger_slot_ram``
     - 2 parity banks of 1,536 x 87, two copies each
     - 96 x 128x64
     - 534,528
   * - Slot successor
     - ``arn_merger_lane_ram``
     - 3,072 x 12, four copies
     - 24 x 128x64
     - 147,456
   * - Event queues
     - ``arn_merger_event_lane``
     - 2 x 1,536 x 12, 2 x 512 x 12, 2 x 1,536 x 12
     - 14 x 128x64
     - 86,016
   * - Read-line free list
     - ``arn_tracker_free_list``
     - 2 x 512 x 10
     - 2 x 128x64
     - 10,240
   * - Fault-slot free lists
     - ``arn_tracker_free_list``
     - 4 x 512 x 10
     - 4 x 128x64
     - 20,480
   * - Read-line sets
     - ``arn_tracker_tag_state``
     - 2 x 512 x 30
     - 4 x 128x64
     - 30,720
   * - Tag free lists
     - ``arn_tracker_free_list``
     - 4 x 256 x 9
     - flops
     - 9,216
   * - Tag response state
     - ``arn_tracker_tag_state``
     - 1,024 x 12
     - flops
     - 12,288
   * - Slot response state
     - ``arn_merger_slot_state``
     - 1,024 x 6
     - flops
     - 6,144
   * - Order-list keys and tails
     - ``arn_merger_lane_ram``
     - 8 ways x 256 sets x 30, four copies each
     - 32 x 128x64
     - 245,760
   * - Order-list valid, mark and lane bits, overflow table
     - ``arn_merger_order_table``, ``arn_merger_lane_ram``
     - 256 x 8 valid, 256 marks, 256 x 8 lanes, 32 x 31 overflow entries
     - flops
     - 5,344

The slot space of 3,072 (1,024 tags and 2,048 fault slots) is not a power of
two, so the slot pointer is 12 bits wide and the merger arrays indexed by slot
have 3,072 entries. A port uses 369 register files (33 of 64x64 and 336 of
128x64). This count is calculated from the arrays in the table by the tiling
rule of ``arn_ram_1r1w``, and ``make synth-port`` counts the same.

The shared violation log, 8 banks of 256 x 192 bits, takes 48 more register
files of 128x64 (each bank three 64-bit words wide), so the block uses 1,524.
The windows and regions of both banks are flops.

The AR and AW queues of the bridge hold ``NumTags`` + 2 entries each, one
for each permitted request, so that a held ARREADY or AWREADY never holds back
a decision. A queue of 16 entries or fewer is built from flops. A deeper one
keeps its 8 oldest entries in flops, which give the head, and the rest in a
back store of two banks (even and odd positions). The back store holds the
power of two at or above ``NumTags`` - 2 entries in all and moves one entry
per cycle to the flops.

The slot successor and the order-list keys and tails are written by two lanes
and read by two ports in every cycle, and the two writes of one cycle can fall
anywhere in the array. Both are built from ``arn_merger_lane_ram``, which
keeps one bank per write lane, one copy of each bank per read port, and a
table in flops of the lane that last wrote each entry. The order-list table
has one such RAM per way. The RAM behaves as follows at its ports:

* A read returns its data in the next cycle, the newest value written before
  the read cycle. When both lanes write one entry in the same cycle, lane 1
  wins.
* An entry written in its own read cycle returns undefined data. The user must
  lay that write over the value read.
* An entry not written since reset returns undefined data.

The bound checker of ``arn_merger_lane_ram`` compares every read outside the
last two cases with a shadow memory.

Each write is registered and reaches the lane table one cycle later, and a
lookup lays the registered writes over the table, so a write address that
arrives late in its cycle is never decoded into every entry in that cycle. The
order-list ways (parameter ``LaneAtRead``) look up the lane in the read cycle
and register it with the read, so that only a 2:1 select follows the register
file. The next-pointer RAM, whose read address comes late from the pick, holds
the read address and looks up the lane in the next cycle.

No full-size layout has been run. The read data buffer and the slot context
are the structures that a full-size layout is least likely to hold, because
together they need 224 register files per port and 896 in the block. With the
2 um placement halo the 289 register files of the earlier 1,024-slot port
covered about 0.17 mm2, and that figure has not been redone for 369.

Slot context
~~~~~~~~~~~~

The response merger of each port keeps a context entry for every order slot,
which is a tag (slots 0 to ``NumTags`` - 1) or a fault slot (the slots after
them). It writes up to two entries and reads up to two in every cycle. The
tracker hands out the two slots of one cycle with opposite parity, whether
they are tags, fault slots or one of each. The context RAM is therefore split
into an even and an odd bank of half the depth, each written by at most one
allocation per cycle and held in one copy per read port. The tag free list
and the fault-slot free list each consist of an even and an odd list. When
every free slot of one kind has the same parity, the tracker takes only one
request of that kind per cycle. If you drive the merger from a testbench, you
must give the two allocations of a cycle slots of opposite parity, because the
bound slot RAM checker fails on any other pair.

The next-pointer RAM is written at the tail of an order list, and two tails
written in one cycle can have the same parity, so it is a lane-banked RAM
(``arn_merger_lane_ram``) rather than a parity-banked one. The merger forwards
a next pointer written in the pick cycle instead of using the value read.

The table gives the storage of the slot structures of one port at the default
sizes. RAM bits are the arrays behind ``arn_ram_1r1w``, and flops are every
other register of the structure, the free-list prefetch rings included. The
figures are calculated from the RTL widths (87-bit context, 12-bit slot
pointer, 10-bit fault-slot index) as the last column shows, and the read data
register of each ``arn_ram_1r1w`` is left out.

.. list-table::
   :header-rows: 1
   :widths: 22 13 9 56

   * - Structure
     - RAM bits
     - Flops
     - Calculation
   * - Context RAM
     - 534,528
     - 2
     - 4 x 1,536 x 87 bits and 2 read selects
   * - Next-pointer RAM
     - 147,456
     - 3,122
     - 4 x 3,072 x 12 bits, a 3,072-flop lane table, 2 held 12-bit read
       addresses and 2 registered lane table writes of 13 bits
   * - Fault-slot free lists
     - 20,480
     - 338
     - Two lists, each with 2 x 512 x 10 bits and 169 flops
   * - Total
     - 702,464
     - 3,462
     -

The 87-bit context holds the order-list fields (ordered, bypass and a 6-bit
entry), the response header fields (source, stream, rtag, opcode, status,
reason and dcount), the 2-bit epoch, the 5-bit regulator and three 10-bit read
lines. A lane-banked context RAM would need 4 x 3,072 x 87 bits and a
3,072-flop lane table, twice the RAM of the parity banks.

With ``ARN_ASAP7_MACROS`` defined, an 87-bit entry takes two 64-bit macro
columns, and each 1,536-entry bank copy takes 12 rows of 128 x 64, so the
context RAM maps to 96 register-file macros of 128 x 64.

Top-level ports
===============

Per-port signals are flat packed arrays with the port index outermost. The
signal of port *p* is element ``[p]``, which is bits ``[p*W+W-1:p*W]`` of the
vector for an element width of *W*. Inputs are sampled and outputs driven on
the rising edge of ``clk``.

Clock, reset and interrupt
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 10 18 50

   * - Name
     - Direction
     - Width
     - Description
   * - ``clk``
     - input
     - 1
     - Clock for the whole block
   * - ``rst_n``
     - input
     - 1
     - Synchronous reset, active low
   * - ``irq``
     - output
     - 1
     - Interrupt, high while any enabled status bit is set (registered)

Link request and response flits
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 10 18 50

   * - Name
     - Direction
     - Width
     - Description
   * - ``rx_valid``
     - input
     - 4
     - Request flit valid
   * - ``rx_ready``
     - output
     - 4
     - Receive buffer has a free entry
   * - ``rx_flit``
     - input
     - 4 x 1024
     - Request flit
   * - ``rx_credit_return``
     - output
     - 4
     - One-cycle pulse per flit that leaves the receive buffer head
   * - ``tx_valid``
     - output
     - 4
     - Response flit valid
   * - ``tx_ready``
     - input
     - 4
     - Link layer takes the response flit
   * - ``tx_flit``
     - output
     - 4 x 1024
     - Response flit

AXI5 manager ports
------------------

Each port has its own AXI5 manager with 1024-bit data and a 52-bit address.
``TagW`` is log2 ``NumTags`` (10 by default).

.. list-table::
   :header-rows: 1
   :widths: 22 10 18 50

   * - Name
     - Direction
     - Width
     - Description
   * - ``m_axi_arvalid``
     - output
     - 4
     - Read address valid
   * - ``m_axi_arready``
     - input
     - 4
     - Read address ready
   * - ``m_axi_arid``
     - output
     - 4 x ``TagW``
     - Read ID (the request's tag)
   * - ``m_axi_araddr``
     - output
     - 4 x 52
     - Read address
   * - ``m_axi_arlen``
     - output
     - 4 x 8
     - Beats minus one
   * - ``m_axi_arsize``
     - output
     - 4 x 3
     - Always 7 (128 bytes)
   * - ``m_axi_arburst``
     - output
     - 4 x 2
     - Always INCR (2'b01)
   * - ``m_axi_arcache``
     - output
     - 4 x 4
     - From the header ``cache`` field
   * - ``m_axi_arprot``
     - output
     - 4 x 3
     - Always 3'b010
   * - ``m_axi_arqos``
     - output
     - 4 x 4
     - From the header ``qos`` field
   * - ``m_axi_awvalid``
     - output
     - 4
     - Write address valid
   * - ``m_axi_awready``
     - input
     - 4
     - Write address ready
   * - ``m_axi_awid``
     - output
     - 4 x ``TagW``
     - Write ID (the request's tag)
   * - ``m_axi_awaddr``
     - output
     - 4 x 52
     - Write address
   * - ``m_axi_awlen``
     - output
     - 4 x 8
     - Beats minus one
   * - ``m_axi_awsize``
     - output
     - 4 x 3
     - 7 for writes, log2 of the length for atomics
   * - ``m_axi_awburst``
     - output
     - 4 x 2
     - INCR (2'b01), or WRAP (2'b10) for an ATOMIC_COMPARE off its length
   * - ``m_axi_awcache``
     - output
     - 4 x 4
     - From the header ``cache`` field
   * - ``m_axi_awprot``
     - output
     - 4 x 3
     - Always 3'b010
   * - ``m_axi_awqos``
     - output
     - 4 x 4
     - From the header ``qos`` field
   * - ``m_axi_awatop``
     - output
     - 4 x 6
     - Atomic operation, 0 for writes
   * - ``m_axi_wvalid``
     - output
     - 4
     - Write data valid
   * - ``m_axi_wready``
     - input
     - 4
     - Write data ready
   * - ``m_axi_wdata``
     - output
     - 4 x 1024
     - Write data, lane-aligned
   * - ``m_axi_wstrb``
     - output
     - 4 x 128
     - Byte strobes
   * - ``m_axi_wlast``
     - output
     - 4
     - Last beat of a burst
   * - ``m_axi_rvalid``
     - input
     - 4
     - Read data valid
   * - ``m_axi_rready``
     - output
     - 4
     - High outside reset
   * - ``m_axi_rid``
     - input
     - 4 x ``TagW``
     - Read data ID
   * - ``m_axi_rdata``
     - input
     - 4 x 1024
     - Read data
   * - ``m_axi_rresp``
     - input
     - 4 x 2
     - Read response
   * - ``m_axi_rlast``
     - input
     - 4
     - Last beat of a burst
   * - ``m_axi_bvalid``
     - input
     - 4
     - Write response valid
   * - ``m_axi_bready``
     - output
     - 4
     - High outside reset
   * - ``m_axi_bid``
     - input
     - 4 x ``TagW``
     - Write response ID
   * - ``m_axi_bresp``
     - input
     - 4 x 2
     - Write response

APB4 slave
----------

.. list-table::
   :header-rows: 1
   :widths: 22 10 18 50

   * - Name
     - Direction
     - Width
     - Description
   * - ``psel``
     - input
     - 1
     - Select
   * - ``penable``
     - input
     - 1
     - Access phase
   * - ``pwrite``
     - input
     - 1
     - Write when high
   * - ``paddr``
     - input
     - 16
     - Byte address
   * - ``pwdata``
     - input
     - 32
     - Write data
   * - ``pstrb``
     - input
     - 4
     - Byte enables for RW registers
   * - ``pprot``
     - input
     - 3
     - Ignored
   * - ``prdata``
     - output
     - 32
     - Read data
   * - ``pready``
     - output
     - 1
     - High outside reset (no wait states)
   * - ``pslverr``
     - output
     - 1
     - High only for a refused COMMIT or a refused regulator write

Request flits
=============

A request flit is either a header flit or a data flit. A header flit has four
256-bit slots, and slot *k* is flit bits ``[256k+255:256k]``. Each slot holds
one request header or is empty (opcode NOP).

Header slot
-----------

Bit 0 is the least significant bit of the slot. Reserved bits are ignored.

.. list-table::
   :header-rows: 1
   :widths: 14 14 8 64

   * - Bits
     - Field
     - Width
     - Meaning
   * - [3:0]
     - ``opcode``
     - 4
     - Request opcode
   * - [6:4]
     - ``amo``
     - 3
     - Atomic operation for ATOMIC_STORE and ATOMIC_LOAD, ignored for other
       opcodes
   * - [7]
     - ``unordered``
     - 1
     - 1 when the response may leave out of request order
   * - [19:8]
     - ``rtag``
     - 12
     - Requester tag, echoed in the response
   * - [31:20]
     - ``source``
     - 12
     - Source ID of the requester
   * - [39:32]
     - ``partition``
     - 8
     - Partition of the requester
   * - [45:40]
     - ``stream``
     - 6
     - Stream of the source
   * - [47:46]
     - ``dcount``
     - 2
     - Data flits declared by this header
   * - [56:48]
     - ``length``
     - 9
     - Length in bytes
   * - [63:57]
     - reserved
     - 7
     -
   * - [115:64]
     - ``addr``
     - 52
     - Byte address
   * - [127:116]
     - reserved
     - 12
     -
   * - [131:128]
     - ``cache``
     - 4
     - ARCACHE or AWCACHE value
   * - [135:132]
     - ``qos``
     - 4
     - ARQOS or AWQOS value
   * - [255:136]
     - reserved
     - 120
     -

Opcodes
-------

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - Value
     - Opcode
     - Operation
   * - 0
     - NOP
     - Empty slot
   * - 1
     - READ
     - Read of 1 to 256 bytes
   * - 2
     - WRITE
     - Write of 1 to 256 bytes
   * - 3
     - ATOMIC_STORE
     - AXI5 AtomicStore
   * - 4
     - ATOMIC_LOAD
     - AXI5 AtomicLoad
   * - 5
     - ATOMIC_SWAP
     - AXI5 AtomicSwap
   * - 6
     - ATOMIC_COMPARE
     - AXI5 AtomicCompare
   * - 7 to 15
     - reserved
     - Malformed (OPCODE)

The ``amo`` field is the AXI5 atomic operation and becomes the low three bits
of AWATOP.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Value
     - ``amo``
     - Operation
   * - 0
     - ADD
     - Add
   * - 1
     - CLR
     - Bit clear
   * - 2
     - EOR
     - Exclusive OR
   * - 3
     - SET
     - Bit set
   * - 4
     - SMAX
     - Signed maximum
   * - 5
     - SMIN
     - Signed minimum
   * - 6
     - UMAX
     - Unsigned maximum
   * - 7
     - UMIN
     - Unsigned minimum

A NOP slot declares no data and produces no response, and its other fields are
ignored. A header flit whose four slots are all NOP is legal and has no effect
beyond its credit.

Data flits
----------

Data flits are lane-aligned. Data flit *k* of a request carries the 128-byte
line ``start_line + k``, where ``start_line`` is the line of the first byte of
the request's window (see `Request geometry`_). Byte *b* of memory travels on
flit byte lane ``b mod 128``, which is flit bits ``[8*(b mod 128)+7:8*(b mod
128)]``. Lanes outside the window carry no meaning.

Framing
-------

The first flit after reset is a header flit. Every slot whose opcode is not
NOP, reserved opcodes included, declares ``dcount`` data flits. The header
flit is followed by as many data flits as the ``dcount`` fields of its
non-NOP slots add up to, first those of slot 0, then slot 1, 2 and 3. The flit
after them is the next header flit. Framing uses ``dcount`` alone, so a
malformed or denied header still consumes exactly the data flits it declares,
and they are dropped.

Request geometry
================

Addresses are byte addresses. A line is 128 bytes (``line(a) = a >> 7``) and a
page is 4 KiB (``page(a) = a >> 12``). Every request has a window of bytes,
and its geometry is taken from the window:

* ``start_line`` and ``start_page`` are the line and page of the window's first
  byte.
* Lines touched = ``line(last byte) - line(first byte) + 1``, which is 1 to 3.
* The request straddles when ``page(first byte) != page(last byte)``. A
  request touches at most two pages, ``start_page`` and, when it straddles,
  ``start_page + 1``.

.. list-table::
   :header-rows: 1
   :widths: 24 30 18 28

   * - Opcode
     - Window
     - Legal ``length``
     - Alignment of ``addr``
   * - READ, WRITE
     - [addr, addr+length)
     - 1 to 256
     - any
   * - ATOMIC_STORE, ATOMIC_LOAD, ATOMIC_SWAP
     - [addr, addr+length)
     - 1, 2, 4, 8
     - multiple of ``length``
   * - ATOMIC_COMPARE
     - [addr & ~(length-1), (addr & ~(length-1)) + length)
     - 2, 4, 8, 16, 32
     - multiple of ``length``/2

These are the AXI5 atomic sizes. For ATOMIC_COMPARE the length is the
outbound size (compare and swap values together), and the address may point
at either half of the aligned window, as AXI5 places the two values. Lines,
pages and strobes of an AtomicCompare come from the aligned window, so a
16-byte compare at an address ending in 0xFF8 is legal and touches one line of
one page. A legal atomic always touches exactly one line.

A READ or WRITE whose bytes run past the top of the 52-bit address space
(``addr + length > 2**52``) has no specified outcome, and your stimulus must
not send one.

Malformed headers
-----------------

A header is malformed when one of the checks below fails. The reason is the
first failing check in table order. Later checks are not evaluated, so the
lines touched used by DCOUNT always come from a legal length.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Order
     - Reason
     - Fails when
   * - 1
     - OPCODE
     - ``opcode`` is 7 to 15
   * - 2
     - LENGTH
     - READ or WRITE with ``length`` 0 or above 256, ATOMIC_STORE, LOAD or
       SWAP with ``length`` not 1, 2, 4 or 8, ATOMIC_COMPARE with ``length``
       not 2, 4, 8, 16 or 32
   * - 3
     - ALIGN
     - ATOMIC_STORE, LOAD or SWAP with ``addr`` not a multiple of ``length``,
       ATOMIC_COMPARE with ``addr`` not a multiple of ``length``/2
   * - 4
     - DCOUNT
     - READ with ``dcount`` not 0, WRITE with ``dcount`` not equal to the
       lines touched, any atomic with ``dcount`` not 1

A malformed header is answered with FAULT and its reason, is logged as a
violation, and is matched against no region.

Access decision
===============

Every well-formed header is checked against the active bank of the region
table, which holds ``NumWindows`` translation windows, ``NumRegions`` regions,
one identity per port and one translation enable per port. Every request reads
its windows, identity and regions from one table, and both lanes of every port
in one cycle use the same table (see `Table commit and epochs`_).

Address translation
-------------------

A port whose translation enable is set translates the address of every
request before the region check. The regions, the AXI5 manager and the
``xlat_page`` of the log entry then see the translated address. The response,
the ordering of responses and the ``addr`` of the log entry see the request as
received. A port whose translation enable is clear passes every address
unchanged and never denies a request for translation. After reset every
translation enable is clear.

A window has an enable, a partition, a size of 2\ :sup:`k` pages and two
page numbers, ``in_base`` and ``out_base`` (40 bits each, address bits
[51:12]). ``size`` holds *k*, 0 to 40, and a value from 41 to 63 acts as 40 but reads back as written.
The page bits of both bases below *k* are ignored, so a window is always
naturally aligned and holds the pages whose bits [39:k] equal those of
``in_base``.

Window *w* hits a request when all of these hold:

* the window is enabled,
* the request's ``partition`` equals the window's partition,
* bits [39:k] of the request's start page equal those of ``in_base``,
* the request does not straddle a page, or its start page is not the last
  page of the window (bits [k-1:0] not all ones). With *k* = 0 every page is
  the last, so a straddling request never hits a window of one page.

The lowest-indexed hitting window translates the request, whatever the other
windows hold, so of two overlapping windows of one partition the lower index
always wins. Translation replaces page bits [39:k] of the address with those
of ``out_base`` and keeps bits [k-1:0] of the page and the 12-bit byte offset.
There is no addition, so the translated address never leaves the 52-bit
address space. The byte offset, the length and the line count are unchanged,
so a request straddles a page after translation exactly when it did before,
its second page is the page after its translated start page, and a READ or
WRITE is split at the same line (see `Reads and writes`_).

A well-formed request on a port with translation enabled that no window hits
is denied with TRANSLATE. That includes a straddling request whose two pages
lie in two different windows, whether or not their ``out_base`` values are
adjacent. Malformed headers are checked on the address as received and are
not translated. An atomic never straddles a page (see `Request geometry`_).

The region match below uses the translated start page and, for a straddling
request, the page after it.

Identity check
--------------

The header passes the identity check of its port when ``source_low <= source
<= source_high`` of the port's identity and bit ``partition`` of the port's
256-bit partition mask is set. The check uses the request as received and
does not depend on translation.

Region match
------------

Region *r* hits the request when all of these hold, with the pages of the
request taken after translation:

* the region is enabled,
* at least one page of the request lies in [``base_page``, ``limit_page``]
  (that is ``base_page <= last page`` and ``limit_page >= start_page``, with
  ``base_page <= limit_page``),
* ``source_low <= source <= source_high`` of the region,
* ``partition`` equals the region's partition.

A region whose ``base_page`` is above its ``limit_page`` holds no page and
never hits. The winner is the hitting region with the highest
``priority_level``, and of equal levels the one with the lower index.

The winner covers the request when ``base_page <= start_page`` and ``last
page <= limit_page``. It grants the request when it has ``perm_read`` for a
READ, ``perm_write`` for a WRITE, and ``perm_atomic`` for any atomic opcode.
Only the winner is considered, so a lower-priority region that would cover or
grant the request never permits it.

Decision and reasons
--------------------

A well-formed request is permitted when the identity check passes, a winner
exists, and the winner covers and grants it. Otherwise it is denied with the
first failing reason in the table.

.. list-table::
   :header-rows: 1
   :widths: 8 16 46 30

   * - Order
     - Reason
     - Fails when
     - Logged region
   * - 1
     - SOURCE
     - ``source`` outside the port's [``source_low``, ``source_high``]
     - none
   * - 2
     - PARTITION
     - ``partition`` bit clear in the port's mask
     - none
   * - 3
     - TRANSLATE
     - translation is enabled on the port and no window hits
     - none
   * - 4
     - NO_MATCH
     - no region hits
     - none
   * - 5
     - STRADDLE
     - the winner does not cover every page of the request
     - the winner
   * - 6
     - PERMISSION
     - the winner does not grant the operation
     - the winner

A logged region of "none" is ``region_hit`` = 0 and ``region`` = 0 in the log
entry, and "the winner" is ``region_hit`` = 1 and ``region`` = its index.
Malformed headers also log none.

Bandwidth regulators
====================

Each port has ``NumRegulators`` regulators (16). A regulator limits the data
rate and the outstanding requests of one partition on its port, which is one
tenant of the link. Policing is its only action. A permitted request that its
regulator does not accept is refused and answered with FAULT and reason RATE,
and no request is ever held back, because every tenant of a link shares one
receive buffer in request order. Each port regulates on its own, so a tenant
that uses several ports gets the sum of their settings.

Settings and state
------------------

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Bits
     - Meaning
   * - ENABLE
     - 1
     - The regulator governs requests
   * - PARTITION
     - 8
     - Partition whose requests it governs
   * - RATE
     - 17
     - Refill per cycle in units of 2\ :sup:`-16` AXI data beats, so up to
       just under two beats per cycle
   * - BURST
     - 14
     - Largest level in beats, 3 or more
   * - LIMIT
     - 11
     - Largest number of accepted requests outstanding. A value above the
       port's 1,024 tags never binds
   * - LEVEL
     - 30
     - Bucket level, 14 integer and 16 fraction bits of beats, read only
   * - OUTSTANDING
     - 11
     - Accepted requests whose response has not retired, read only
   * - REFUSALS
     - 32
     - Refused requests, read only, wraps

A request costs the AXI data beats it moves, which is the number of 128-byte
lines it touches (1 to 3, see `Request geometry`_). Every atomic costs 1.
Below, a cost or the burst compared with LEVEL is taken in the same units as
LEVEL, that is multiplied by 2\ :sup:`16`.

Lookup and check
----------------

In a request's lookup cycle, the lowest-indexed regulator of its port whose
ENABLE is set and whose PARTITION equals the request's ``partition`` governs
the request. A request that no regulator governs is not regulated.

Only a request that the access decision permits meets its regulator. In the
request's decision cycle it is accepted when both of these hold, with LEVEL,
OUTSTANDING and LIMIT as held in that cycle:

* LEVEL is at least its cost,
* OUTSTANDING is below LIMIT.

Two headers of a port share a decision cycle as a pair, lane A being the
older (see `Decision cycle`_). When lane A is accepted by the same regulator
that governs lane B, lane B is accepted only when LEVEL minus lane A's cost is
at least lane B's cost and OUTSTANDING + 1 is below LIMIT. In every other case
lane B is checked like lane A. A refused lane A therefore leaves the level and
the count to lane B, and lane B can be accepted when lane A is refused.

A permitted request that is not accepted is refused with reason RATE. A
denied or malformed request is answered as in `Decision and reasons`_, and it
never changes LEVEL, OUTSTANDING or REFUSALS.

Update rule
-----------

At the end of every cycle, every regulator of the port, enabled or not,
updates its state:

* LEVEL becomes min(LEVEL - *C* + RATE, BURST), where *C* is the cost of the
  requests it accepted in the cycle (0 to 6 beats).
* OUTSTANDING grows by the requests it accepted in the cycle (0 to 2) and
  falls by its requests that retired in the cycle (0 to 2).
* REFUSALS grows by the requests it refused in the cycle before (0 to 2).

The check keeps *C* at or below LEVEL, so LEVEL never falls below zero, and
it never exceeds BURST. A write of the settings then acts on this result at
the end of its access phase:

* A write that sets ENABLE while it is clear sets LEVEL to BURST.
* A write of BURST sets LEVEL to the smaller of LEVEL and the new BURST.

A request retires when its response header does (see `Statistics`_, where
each response header is counted as it retires). An accepted request is
counted against the regulator that accepted it until it retires, whatever is
written to that regulator meanwhile, so OUTSTANDING stays exact when a
regulator is disabled and enabled again. A disabled regulator is never found
by a lookup, but its OUTSTANDING goes on falling as its requests retire, and
its LEVEL goes on refilling.

Decision cycle
--------------

Every header's lookup and decision cycles are fixed relative to
``rx_credit_return``. Each accepted flit is returned by exactly one pulse, in
flit order (see `Link flow control and credits`_), and a header flit's pulse
comes in the cycle after the unpacker takes the flit. Let *K* be the cycle of
that pulse. The non-NOP headers of the flit, in slot order, are then handled
as follows, whatever the load:

.. list-table::
   :header-rows: 1
   :widths: 28 14 20 18 20

   * - Headers of the flit
     - Lane
     - Translation cycle
     - Lookup cycle
     - Decision cycle
   * - first and second
     - A and B
     - *K*
     - *K* + 1
     - *K* + 3
   * - third and fourth
     - A and B
     - *K* + 1
     - *K* + 2
     - *K* + 4

The translation cycle is the one in which the request reads its windows and
is counted under an epoch (see `Table commit and epochs`_). At zero load *K*
is cycle 2 of the stage table in `Latency and throughput`_, the lookup is
cycle 3 and the decision cycle 5.

When settings take effect
-------------------------

A register write takes effect at the end of its APB access phase. A write in
access cycle *w* therefore governs:

* through ENABLE and PARTITION, every request whose lookup cycle is *w* + 1
  or later,
* through RATE, BURST and LIMIT, every decision in cycle *w* + 1 or later.

RATE acts through the update at the end of each cycle, so the old RATE still
refills LEVEL at the end of cycle *w*, and a decision sees the new RATE in
LEVEL from cycle *w* + 2 on.

A request looked up before the write keeps the regulator it found, even when
the write disables that regulator or moves it to another partition, and is
checked in its decision cycle against that regulator's state and settings of
that cycle.

A write that would change PARTITION while OUTSTANDING is not zero in its access
cycle is answered with PSLVERR and changes nothing, ENABLE included, so that
one tenant's requests are never counted against another's. A write whose new
BURST is below 3 is answered with PSLVERR and changes nothing, because a
three-line request could never be accepted. Writes that change only ENABLE,
and writes that leave PARTITION as it is, are never refused.

Refusal response
----------------

A refused request is answered with status FAULT, reason RATE and no data flits,
whatever its opcode, and in stream order like a denied request. It takes a
fault slot, no tag and no read line, never reaches AXI, and its data flits are
dropped. It is not a violation, so it is not logged and has no drop counter.
It is counted in the port's REFUSED statistics counter and in REFUSALS of the
regulator that governs it. The requester can tell a refusal from a denial and
from a link fault by its reason and send the request again. A refusal holds
its fault slot until the responses ahead of it on its key have left, and the
limit that this sets on one ordered stream is given in `Flow control and
freedom from deadlock`_.

Sizing the settings
-------------------

The limits of a port's regulators share its 1,024 tags and 1,024 read lines.
When the limits of the enabled regulators add up to more than 1,024, or to
more than 341 where tenants send three-line reads, one tenant can still take
every tag or read line and stop the port's intake for all tenants (see `Flow
control and freedom from deadlock`_). A burst below the largest cost of a
tenant's requests refuses those requests for good, which the PSLVERR rule on
BURST prevents for 3 beats.

Responses
=========

Every non-NOP request header gets exactly one response header on its port's
``tx_flit``. A response flit is a header flit or a data flit, framed the same
way as requests. A header flit carries 1 to 4 response headers in slots 0 to
n-1, and its unused slots are all zero (opcode NOP). The data flits of those
responses follow in slot order before the next header flit. How many responses
share a header flit is free, and your checker must accept any packing.

Response header slot
--------------------

.. list-table::
   :header-rows: 1
   :widths: 14 14 8 64

   * - Bits
     - Field
     - Width
     - Meaning
   * - [3:0]
     - ``opcode``
     - 4
     - Request opcode, echoed (reserved values included)
   * - [5:4]
     - ``status``
     - 2
     - Status code
   * - [9:6]
     - ``reason``
     - 4
     - Reason code
   * - [11:10]
     - ``dcount``
     - 2
     - Data flits following for this response
   * - [23:12]
     - ``rtag``
     - 12
     - Requester tag, echoed
   * - [35:24]
     - ``source``
     - 12
     - Source ID, echoed (the switch routes the response by it)
   * - [41:36]
     - ``stream``
     - 6
     - Stream, echoed
   * - [255:42]
     - reserved
     - 214
     - Zero

Status and reason codes
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Status
     - Name
     - Meaning
   * - 0
     - OK
     - Permitted and the fabric answered OKAY or EXOKAY
   * - 1
     - POISON
     - Denied READ
   * - 2
     - FAULT
     - Denied WRITE or atomic, malformed header, or refused request
   * - 3
     - FABRIC_ERROR
     - Permitted and the fabric answered SLVERR or DECERR

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Reason
     - Name
     - Used with
   * - 0
     - NONE
     - OK
   * - 1
     - OPCODE
     - FAULT
   * - 2
     - LENGTH
     - FAULT
   * - 3
     - ALIGN
     - FAULT
   * - 4
     - DCOUNT
     - FAULT
   * - 5
     - SOURCE
     - POISON, FAULT
   * - 6
     - PARTITION
     - POISON, FAULT
   * - 7
     - NO_MATCH
     - POISON, FAULT
   * - 8
     - STRADDLE
     - POISON, FAULT
   * - 9
     - PERMISSION
     - POISON, FAULT
   * - 10
     - SLVERR
     - FABRIC_ERROR
   * - 11
     - DECERR
     - FABRIC_ERROR
   * - 12
     - TRANSLATE
     - POISON, FAULT
   * - 13
     - RATE
     - FAULT

Reason codes follow no precedence. TRANSLATE and RATE were given the next free
codes, so the codes 1 to 11 keep their meaning.

Response data
-------------

.. list-table::
   :header-rows: 1
   :widths: 34 18 12 36

   * - Request and outcome
     - Status
     - ``dcount``
     - Data flits
   * - Malformed (any opcode)
     - FAULT
     - 0
     -
   * - READ, denied
     - POISON
     - lines touched
     - all zero
   * - WRITE or atomic, denied
     - FAULT
     - 0
     -
   * - Refused (any opcode)
     - FAULT
     - 0
     -
   * - READ, permitted
     - OK
     - lines touched
     - flit *k* is the R beat of line ``start_line + k``
   * - ATOMIC_LOAD, SWAP, COMPARE, permitted
     - OK
     - 1
     - the single R beat
   * - WRITE, ATOMIC_STORE, permitted
     - OK
     - 0
     -
   * - Permitted, fabric error
     - FABRIC_ERROR
     - as for OK
     - all zero

Data flits carry the whole 1024-bit R beat as the fabric returned it, lanes
outside the window included. For a read split at a page boundary the first
burst's beats come first, then the second's. The fabric status of a permitted
request is the worst RRESP and BRESP of all its R beats and B responses, in
the order DECERR, SLVERR, OKAY, with EXOKAY counted as OKAY. Any SLVERR or
DECERR gives FABRIC_ERROR with reason SLVERR or DECERR.

Ordering
========

Ordering applies per port. The key of a request is its exact 18-bit
(``source``, ``stream``) pair. Responses of ordered requests (``unordered`` =
0) leave in request order per key. Request order is the order of the header
flits on ``rx_flit`` and, within one flit, slot order. Every ordered request
takes part, whether permitted, denied, refused or malformed, and for a malformed header
the key and flag are taken from its fields as received.

The ordering rules are:

* Two ordered requests with the same key are answered in request order. A
  denied request behind a permitted one on the same key waits for the
  permitted one's fabric response.
* Responses of different keys may leave in any order, even when the keys share
  an order-list set.
* An unordered request is answered when its own response is complete,
  regardless of any other request, and ordered responses of its key may pass
  it.
* Requests are not ordered at the fabric. Two requests that meet on one
  address, from one key or from any two keys or ports, may reach memory in
  either order. A requester that needs a write to be seen by a later access
  must wait for the write's response.
* The requester tag is not checked. Two outstanding requests with the same
  ``rtag`` are answered separately, each by the rules above.
* A COMMIT does not affect ordering. Requests of one key checked under
  different tables, including requests on either side of the COMMIT cycle,
  are answered in request order.

Order-list table
----------------

Each port tracks its active keys in an order-list table of ``NumOrderSets``
(256) sets of ``NumOrderWays`` (8) ways, and a fully associative overflow table
of ``NumOrderOverflow`` (32) entries shared by all sets. The set of a key is

::

   set = (source[7:0] ^ (source[11:8] << 4) ^ (stream << 2)) mod NumOrderSets

which at 256 sets is ``source[7:0] ^ {source[11:8], 4'b0} ^ {stream, 2'b0}``.
A way or an overflow entry holds one exact key. Every lookup searches the
key's set and the whole overflow table in one cycle. An ordered request of
a key with no request outstanding takes a free way of its set, or a free
overflow entry when every way of the set holds another key. The entry is freed
when the last outstanding response of that key leaves the port. Unordered
requests take no entry. When the two requests of one lookup both need the last
free way of a set or the last free overflow entry, the earlier one in request
order takes it.

The keys and tails of the ways are held in register files, and the valid bits,
the set marks and the overflow table in flops. The response merger registers
each pair of allocations from the tracker into a lookup stage and reads the two
sets in the cycle before, so a request is looked up one cycle after the merger
accepts it. The read returns undefined data for the ways written in its own
cycle and misses the ways decided in it, so the merger lays both groups of
writes over the ways it read, the older group first and lane 1 last. Every
lookup therefore sees all earlier decisions. The bound checker of each lane
RAM skips exactly the ways written in their read cycle, and the bound checker
of the order-list table compares every valid way of the overlaid row with the
decisions made before it. The merger accepts a new pair in every cycle while
the lookups succeed.

The slot state takes the lookup's result one cycle late. The head bit of each
allocated tag, and the successor bit of the tail that a request is appended
to, are registered in the lookup cycle and written in the next. In that cycle
a done reads the head bit, and an emission reads the successor bit, with the
registered writes laid over them, and a hand-off sets the head bit over the
registered write. Eligibility and its timing are therefore the same as if the
bits were written in the lookup cycle.

A set conflict has no effect while the overflow table has a free entry. This
holds whenever fewer than ``NumOrderWays + NumOrderOverflow`` (40) ordered keys
are live on the port, however they fold. Keys spread by the fold stay far from
the bound: with 1,024 live keys placed at random, the overflow table holds
about nine of them on average.

The table is full for a request when its set and the overflow table hold only
other keys. A denied, refused or malformed ordered request that finds the table full is
answered without a list, at once, and its set is marked until that response
leaves. While the mark is set, every later request of that set that finds no
entry of its own key waits, so a later request of the same key can never pass
the fault. It waits for the fault's response, never for the fabric. Faults
that queue this way in one set leave three or four cycles apart.

A permitted ordered request that finds the table full stops the port from
taking decided requests, in order, until a way of its set or an overflow entry
is freed. Later requests of every key on that port wait behind it, and the
receive buffer then backpressures the link. Nothing is lost or reordered by the
stall.

A pair that waits in the lookup stage, for a free entry or behind a set mark,
must read its sets again before it looks up once more, so it looks up every
second cycle and a stall lasts up to one cycle longer than the wait itself.
While a pair waits, the merger takes at most one more pair from the tracker and
then holds the tracker off until the waiting pair is taken.

AXI5 manager
============

Each port issues the permitted requests of its link on its own AXI5 manager.
Denied and malformed requests never appear on AXI.

IDs
---

The AXI ID of a request is its tag, which the port takes at the decision. Every
outstanding transaction of a port has its own ID across AR and AW, except the
two bursts of a split request, which share one. A tag is reused only after the
response of its previous request has left on ``tx_flit``. Reads issue in
decision order on AR, and writes and atomics in decision order on AW. The
second burst of a split request directly follows its first, on AR and on AW.
The order between AR and AW is free.

Reads and writes
----------------

The address on AXI is the translated address when translation is enabled on
the port, and the header address otherwise. Below, ``addr`` is that address.

A READ or WRITE that straddles a page is split into two bursts with the same
ID. The first burst has ``addr`` and the lines up to the end of the first
page, and the second has the base address of the next page and the remaining
lines.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Signal
     - Value
   * - ARADDR, AWADDR
     - ``addr`` for the first burst, the next page's base for the second
   * - ARLEN, AWLEN
     - lines of the burst minus 1
   * - ARSIZE, AWSIZE
     - 7 (128 bytes)
   * - ARBURST, AWBURST
     - INCR
   * - ARCACHE, AWCACHE
     - header ``cache``
   * - ARQOS, AWQOS
     - header ``qos``
   * - ARPROT, AWPROT
     - 3'b010
   * - AWATOP
     - 0
   * - WDATA
     - the data flit of that line, as received
   * - WSTRB
     - the bytes of [addr, addr+length) within that line
   * - WLAST
     - high on the last beat of each burst

A write sends one W beat per line. A read expects its R beats with one RLAST
per burst, and a write expects one B per burst.

Atomics
-------

An atomic is one AW transfer and one W beat.

.. list-table::
   :header-rows: 1
   :widths: 22 18 16 44

   * - Opcode
     - AWATOP
     - AWSIZE
     - Expected responses
   * - ATOMIC_STORE
     - 6'b010ooo
     - log2 ``length``
     - one B
   * - ATOMIC_LOAD
     - 6'b100ooo
     - log2 ``length``
     - one R beat (RLAST) and one B
   * - ATOMIC_SWAP
     - 6'b110000
     - log2 ``length``
     - one R beat (RLAST) and one B
   * - ATOMIC_COMPARE
     - 6'b110001
     - log2 ``length``
     - one R beat (RLAST) and one B

Here ``ooo`` is the ``amo`` field. AWADDR is ``addr`` as given under `Reads
and writes`_, so translated on a port with translation enabled. AWLEN is 0,
and cache, QoS and protection follow the read and write rules. AWBURST is INCR,
except for an ATOMIC_COMPARE whose ``addr`` is a multiple of ``length``/2 but
not of ``length``. AXI5 makes that AtomicCompare a WRAP burst, so that its one
transfer covers the aligned window with the compare value at AWADDR. WDATA is
the data flit, WSTRB covers exactly the window bytes (the full aligned window
for ATOMIC_COMPARE), and WLAST is 1.

Channel rules
-------------

* The AW transfer of a write or atomic is not presented until every data flit
  of that request has been accepted on ``rx_flit``. AWVALID for it is never
  high before the cycle after the handshake of its last data flit.
* W beats never wait for AWREADY and AW never waits for WREADY. A W burst may
  be presented before, with or after its AW.
* W bursts leave in AW order, and the beats of different writes are never
  interleaved.
* RREADY and BREADY are high in every cycle outside reset. R beats of
  different IDs may interleave and arrive in any order between IDs.

The subordinate must follow AXI5. The block's behaviour is unspecified for a
response whose ID is not outstanding or whose beat count is wrong.

Link flow control and credits
=============================

The request link uses both valid/ready and credits. ``rx_ready`` is high
whenever the port's 64-entry receive buffer has a free entry and the block is
out of reset, and a flit is accepted in a cycle with ``rx_valid`` and
``rx_ready`` both high. While ``rx_valid`` is high and ``rx_ready`` low, the
link layer keeps ``rx_valid`` high and ``rx_flit`` stable. After reset the
link layer holds ``RxDepth`` (64) credits and spends one per accepted flit.
``rx_credit_return`` pulses high for one cycle for each flit that leaves the
head of the receive buffer, at most once per cycle, in the cycle after it
leaves. Every accepted flit is returned by exactly one pulse, in flit order,
whether it is a header flit, a data flit or dropped data. A header flit leaves
the head when the unpacker takes it, so its pulse also fixes the decision
cycles of its headers (see `Decision cycle`_). A data flit leaves the head
when the write data buffer takes it or it is dropped. A link layer that sends
only while it holds a credit never finds ``rx_ready`` low.

The response link is standard valid/ready. While ``tx_valid`` is high and
``tx_ready`` low, ``tx_valid`` stays high and ``tx_flit`` stays stable. The
link layer may hold ``tx_ready`` low for any time, and the port then stops
taking requests once its resources are full (see `Flow control and freedom
from deadlock`_).

Table commit and epochs
=======================

Software writes regions, windows, port identities and translation enables
into the shadow bank, then writes COMMIT with bit 0 set. A COMMIT that is
accepted loads the shadow bank into the active bank in two parts and advances
the 2-bit epoch by one, modulo 4:

* The windows, the translation enables and the epoch are loaded at the end of
  the APB access cycle (the clock edge that ends it).
* The regions and the port identities are loaded at the next clock edge,
  because a request reads them one cycle after its windows.

APB transfers are at least two cycles apart, so the shadow bank cannot change
between the two loads. Every request reads one table: its windows and
translation enable in its translation cycle, and its identity and regions in
the cycle after it, both from the same commit. A request whose translation
cycle falls in the access cycle or earlier is translated and checked against
the old table and counted under the old epoch. A request whose translation
cycle is later uses the new table and epoch. Both lanes of every port in one
cycle use the same table. At zero load the translation cycle is the handshake
cycle of the header flit plus 2 for the first two headers of the flit and
plus 3 for the third and fourth, counting only slots that are not NOP (see
`Latency and throughput`_). Under load a header can wait before its
translation cycle, so one accepted before the access cycle may see either
table. Translation cycles follow request order on each port, so once a header
of a port has used the new table, every later header of that port does too.
Every header accepted on ``rx_flit`` in or after the access cycle is checked
against the new table. A COMMIT is accepted also while an earlier commit is
still draining. A commit that sets or clears a port's translation enable
applies to the port's requests in the same way, so every request of the port
is either translated under the new table or passed unchanged under the old
one.

Each port counts its outstanding requests per epoch. A header (permitted,
denied, refused or malformed) is counted in its translation cycle under the epoch of
the table it read, and uncounted once its response header has left on
``tx_flit``. A response flit can carry four headers while a port uncounts two
per cycle, so the uncount can follow the header by up to 16 cycles.

A COMMIT whose next epoch (current + 1 modulo 4) still has requests counted on
any port is refused. The access completes with PSLVERR high, and neither bank,
the epoch nor COMMIT_DONE changes. This needs a request to outlive three
commits. A write to COMMIT with bit 0 clear does nothing and completes without
PSLVERR.

The status seen by software is as follows:

* TABLE_STATUS.EPOCH shows the new epoch from the cycle after an accepted
  COMMIT.
* TABLE_STATUS.PENDING is 1 while any port has a request of an epoch other
  than the current one outstanding. It reads 1 from the cycle after every
  accepted COMMIT, also when nothing of an older epoch is outstanding, and is
  cleared at the clock edge at which COMMIT_DONE is set.
* An accepted COMMIT clears IRQ_STATUS.COMMIT_DONE in its access cycle,
  overriding any setting from an earlier epoch's drain in that cycle.
  COMMIT_DONE is set when every count of every epoch other than the current
  one is zero on every port, once for each accepted COMMIT. A COMMIT accepted
  before the previous one has drained takes over that drain, so COMMIT_DONE
  is then set once for both. A W1C clear after that leaves it clear until the
  next COMMIT drains.

PENDING, COMMIT_DONE and the COMMIT refusal follow the responses with a lag of
at most 24 cycles. Neither PENDING nor COMMIT_DONE shows an epoch as drained
before the cycle after its last response header leaves, and COMMIT_DONE is set
no later than 24 cycles after it or 8 cycles after the access cycle, whichever
is later. A COMMIT must be refused while a request of the next epoch is
outstanding, may be refused within 24 cycles after the last such response
left, and must be accepted otherwise.

Reset
=====

``rst_n`` is synchronous and active low and resets the whole block. It must be
low for at least one rising edge of ``clk``, and it is shared with the link
layer and the AXI5 subordinates, which reset with the block. Every request,
response and AXI transaction in flight is discarded without a response, every
register returns to its reset value, both banks of the region table return to
the values below, the epoch and all counts become 0, and the
violation log is emptied.

After reset every regulator is disabled with the register reset values of
`Regulators`_, LEVEL, OUTSTANDING and REFUSALS zero. After reset every region
and every window of both banks is disabled, every translation enable is
clear, and every port identity is
permissive (``source_low`` 0, ``source_high`` 0xFFF, every partition bit set),
so every well-formed request is denied with NO_MATCH until software commits a
table.

While ``rst_n`` is low the outputs are:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Output
     - Value during reset
   * - ``rx_ready``, ``m_axi_rready``, ``m_axi_bready``, ``pready``
     - 0
   * - ``tx_valid``, ``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``
     - 0
   * - ``rx_credit_return``, ``irq``, ``pslverr``
     - 0
   * - ``tx_flit``, every other ``m_axi_*`` output, ``prdata``
     - any value, not to be sampled

No port accepts a transfer while the block is in reset. In the first cycle
with ``rst_n`` high, ``rx_ready`` and ``pready`` are high, and a flit or an
APB access presented in that cycle is accepted. An APB transfer under way
during reset also completes in that cycle, and a read then returns the value
that the register held in the last reset cycle. That is its reset value when
``rst_n`` was low for at least two cycles.

Register map
============

The APB4 slave has a 16-bit byte address and 32-bit registers. It has no wait
states, so PREADY is high outside reset and every access completes in its
access phase. A write takes effect at the end of its access phase. Reads of
unmapped addresses and of WO registers return 0, and writes to unmapped
addresses and to RO registers are ignored. PSTRB applies to RW registers only.
IRQ_STATUS and the WO registers act on PWDATA regardless of PSTRB. PSLVERR is
high only for a refused COMMIT and for the refused regulator writes of `When
settings take effect`_. Bits not listed read 0.

PADDR[1:0] are ignored, so every access acts on the whole 32-bit word.

Control and status
------------------

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 12 54

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x41524E01
     - [31:0] block identifier
   * - 0x0004
     - PARAMS
     - RO
     - 0xF4040080
     - [15:0] ``NumRegions``, [19:16] ports (4), [27:20] ``NumWindows``,
       [31:28] ``NumRegulators`` - 1
   * - 0x0010
     - IRQ_STATUS
     - W1C
     - 0
     - [0] THRESHOLD, [1] TIMER, [2] DROP, [3] COMMIT_DONE
   * - 0x0014
     - IRQ_ENABLE
     - RW
     - 0
     - [3:0] enable for the IRQ_STATUS bit of the same position
   * - 0x0100
     - COMMIT
     - WO
     - 0
     - [0] write 1 to commit the shadow bank
   * - 0x0104
     - TABLE_STATUS
     - RO
     - 0
     - [1:0] EPOCH, [4] PENDING

``irq`` is ``|(IRQ_STATUS & IRQ_ENABLE)`` registered, so it follows a change
of either register one cycle later. Writing 1 to an IRQ_STATUS bit clears it.
When the hardware sets a bit in the cycle that software clears it, the bit
stays set. Events of several bits in one cycle set every one of them.

Port identities (shadow)
------------------------

Port *p* (0 to 3) has its identity at 0x0400 + 0x40 * *p*. Offsets 0x08 to
0x1C are reserved. The translation enable is committed with the windows, one
clock edge before the rest of the identity (see `Table commit and
epochs`_).

.. list-table::
   :header-rows: 1
   :widths: 16 22 8 14 40

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - SOURCE_RANGE
     - RW
     - 0x0FFF0000
     - [11:0] ``source_low``, [27:16] ``source_high``
   * - +0x04
     - TRANSLATE
     - RW
     - 0
     - [0] translation enable of the port
   * - +0x20 + 4 *k*
     - PARTITION_MASK_k
     - RW
     - 0xFFFFFFFF
     - bit *j* enables partition 32 *k* + *j* (*k* = 0 to 7)

Regions (shadow)
----------------

Region *r* (0 to ``NumRegions`` - 1) is at 0x1000 + 0x20 * *r*. Offsets
+0x18 and +0x1C are reserved, and addresses of regions at or above
``NumRegions`` are unmapped. Pages are 40-bit page numbers (address bits
[51:12]), and both ``base_page`` and ``limit_page`` are inclusive.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 8 58

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - BASE_LO
     - RW
     - 0
     - [31:0] ``base_page`` bits [31:0]
   * - +0x04
     - BASE_HI
     - RW
     - 0
     - [7:0] ``base_page`` bits [39:32]
   * - +0x08
     - LIMIT_LO
     - RW
     - 0
     - [31:0] ``limit_page`` bits [31:0]
   * - +0x0C
     - LIMIT_HI
     - RW
     - 0
     - [7:0] ``limit_page`` bits [39:32]
   * - +0x10
     - SOURCE
     - RW
     - 0
     - [11:0] ``source_low``, [27:16] ``source_high``
   * - +0x14
     - ATTR
     - RW
     - 0
     - [0] enable, [1] ``perm_read``, [2] ``perm_write``, [3]
       ``perm_atomic``, [15:8] ``priority_level``, [23:16] partition

Windows (shadow)
----------------

Window *w* (0 to ``NumWindows`` - 1) is at 0x0800 + 0x20 * *w*. Offsets
+0x14 to +0x1C are reserved, and addresses of windows at or above
``NumWindows`` are unmapped. The bases are 40-bit page numbers, and their
bits below ``size`` are stored and read back but ignored by translation.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 8 58

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - IN_BASE_LO
     - RW
     - 0
     - [31:0] ``in_base`` bits [31:0]
   * - +0x04
     - IN_BASE_HI
     - RW
     - 0
     - [7:0] ``in_base`` bits [39:32]
   * - +0x08
     - OUT_BASE_LO
     - RW
     - 0
     - [31:0] ``out_base`` bits [31:0]
   * - +0x0C
     - OUT_BASE_HI
     - RW
     - 0
     - [7:0] ``out_base`` bits [39:32]
   * - +0x10
     - ATTR
     - RW
     - 0
     - [0] enable, [13:8] ``size`` (*k*, 0 to 40), [23:16] partition

Shadow registers read back the shadow bank. The active bank cannot be read. A
COMMIT copies every shadow value written by an earlier completed access. You
can write the shadow bank at any time, also while PENDING is 1, and the writes
reach the active bank only at the next accepted COMMIT.

Violation logger
----------------

Every malformed or denied header is a violation. Each port reports up to two
per cycle, and all of them enter the log in one order: by the cycle they were
decided, then by port, then lane 0 before lane 1. Within one port that is
request order. The log holds 2,048 entries. A violation that finds the log full
is not written, and it is counted in the drop counter of its reason and sets
IRQ_STATUS.DROP. Drop counters are exact however many violations arrive in one
cycle. The first violation in log order after reset or after LOG_CLEAR bit 0
is also captured in the FIRST registers, which keep it until the next clear.

.. list-table::
   :header-rows: 1
   :widths: 16 18 8 8 50

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0200
     - LOG_COUNT
     - RO
     - 0
     - [11:0] unread entries, 0 to 2048
   * - 0x0204
     - LOG_POP
     - WO
     - 0
     - [0] write 1 to remove the oldest entry (no effect when empty)
   * - 0x0208
     - LOG_CLEAR
     - WO
     - 0
     - [0] empty the log and clear the first error, [1] clear the drop
       counters
   * - 0x0210 + 4 *k*
     - LOG_ENTRY0 to 3
     - RO
     - 0
     - bits [32k+31:32k] of the oldest entry (*k* = 0 to 3), 0 when the log
       is empty
   * - 0x02A0 + 4 (*k* - 4)
     - LOG_ENTRY4 and 5
     - RO
     - 0
     - bits [32k+31:32k] of the oldest entry (*k* = 4, 5), 0 when the log is
       empty
   * - 0x0220
     - FIRST_STATUS
     - RO
     - 0
     - [0] VALID
   * - 0x0230 + 4 *k*
     - FIRST_ENTRY0 to 3
     - RO
     - 0
     - bits [32k+31:32k] of the first-error entry (*k* = 0 to 3), 0 while
       FIRST_STATUS.VALID is 0
   * - 0x02B0 + 4 (*k* - 4)
     - FIRST_ENTRY4 and 5
     - RO
     - 0
     - bits [32k+31:32k] of the first-error entry (*k* = 4, 5), 0 while
       FIRST_STATUS.VALID is 0
   * - 0x0240
     - COAL_THRESHOLD
     - RW
     - 0
     - [11:0] unread entries that set THRESHOLD, 0 disables
   * - 0x0244
     - COAL_TIMER
     - RW
     - 0
     - [15:0] cycles from the first unreported entry to TIMER, 0 disables
   * - 0x0260 + 4 (*n* - 1)
     - DROP_COUNT_n
     - RO
     - 0
     - [31:0] violations of reason *n* (1 to 9) dropped, saturating
   * - 0x0284
     - DROP_COUNT_TRANSLATE
     - RO
     - 0
     - [31:0] violations of reason TRANSLATE (12) dropped, saturating

Log timing
~~~~~~~~~~

A port places each violation record at its boundary two cycles after its
decision cycle (cycle 7 for the first pair of a header flit at zero load). The
rules below count from that cycle, called *t* for a record, and from the
cycle of an APB access phase, called *c*. A read whose setup phase is in cycle
*k* returns the register value held in cycle *k*, and a write takes effect at
the end of its access phase, so it is seen from cycle *c* + 1.

* Records at the boundary in cycle *t* are added in cycle *t* + 3. LOG_COUNT,
  LOG_ENTRY, the FIRST registers, DROP_COUNT and the THRESHOLD, TIMER and DROP
  bits of IRQ_STATUS change at the end of that cycle, so a read with its setup
  phase in cycle *t* + 4 or later sees them. The records of one cycle are
  added together.
* Whether a record fits is decided for cycle *t* alone. It fits when the
  entries held or in flight, plus the records ahead of it in the same cycle,
  are fewer than 2,048. Entries in flight are records at the boundary before
  cycle *t* that fitted and are not yet added.
* LOG_POP in cycle *c* removes the oldest entry when LOG_COUNT held in cycle
  *c* is nonzero, and does nothing otherwise, also when records are in
  flight. LOG_COUNT drops at the end of cycle *c* and LOG_ENTRY shows the next
  entry from cycle *c* + 1. A pop and an addition in the same cycle both take
  effect. The freed entry can take a record at the boundary in cycle *c* + 1
  or later, never one in cycle *c*, so a pop in the cycle of a full batch does
  not make room for that batch.
* LOG_CLEAR bit 0 in cycle *c* empties the log, discards every record at the
  boundary in cycle *c* or earlier that has not yet been added, clears the
  first error and stops the coalescing timer. Records at the boundary from
  cycle *c* + 1 on enter the empty log, and the first of them is captured.
  Drops of the discarded records stay counted.
* LOG_CLEAR bit 1 in cycle *c* clears every drop counter, including the drops
  of records at the boundary in cycle *c* or earlier that are not yet added.
  Drops of records from cycle *c* + 1 on are counted.
* A LOG_CLEAR bit 0 in cycle *c* also discards the records due to be added in
  cycle *c*. Nothing is added in that cycle, so THRESHOLD is not set and the
  timer does not start in it, but a timer whose last cycle is *c* still sets
  TIMER. DROP is set for every record that did not fit, whether or not a clear
  of either kind falls between its boundary cycle and *t* + 3.

Coalescing
~~~~~~~~~~

An entry is unreported from the cycle it is added until THRESHOLD or TIMER
is next set. An entry added in the cycle either bit is set counts as reported.
Each rule below names the cycle *u* in which the hardware acts, and the
status bit is seen from cycle *u* + 1.

* THRESHOLD is set in a cycle *u* in which entries are added and LOG_COUNT
  after cycle *u* (with a pop in cycle *u* taken off) is at or above
  COAL_THRESHOLD. COAL_THRESHOLD is the value held in cycle *u*, and 0
  disables it. A value above 2,048 is never reached.
* The coalescing timer starts in a cycle *u* in which entries are added while
  it is stopped, THRESHOLD is not set in that cycle and COAL_TIMER held in
  cycle *u* is nonzero. It then sets TIMER in cycle *u* + COAL_TIMER and stops.
  With COAL_TIMER 1 that is the next cycle. A change of COAL_TIMER applies
  from the next start.
* THRESHOLD set while the timer runs stops it. When THRESHOLD and the timer's
  last cycle meet, both bits are set.
* DROP is set in cycle *t* + 3 when a record at the boundary in cycle *t* did
  not fit.
* Pops do not stop the timer.

Regulators
----------

Regulator *r* of port *p* has its registers at 0x2000 + 0x200 * *p* + 0x20 *
*r*, for *r* below ``NumRegulators``. The words of higher indices are
unmapped. The fields are those of `Settings and state`_, and the rules for
writes are in `When settings take effect`_. A read with its setup phase in
cycle *k* returns the value held in cycle *k*, so it sees every update made at
the end of cycle *k* - 1.

.. list-table::
   :header-rows: 1
   :widths: 10 26 8 10 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - REGULATOR_CONTROL
     - RW
     - 0
     - [0] ENABLE, [15:8] PARTITION
   * - +0x04
     - REGULATOR_RATE
     - RW
     - 0
     - [16:0] RATE
   * - +0x08
     - REGULATOR_BURST
     - RW
     - 3
     - [13:0] BURST
   * - +0x0C
     - REGULATOR_LIMIT
     - RW
     - 0x400
     - [10:0] LIMIT
   * - +0x10
     - REGULATOR_LEVEL
     - RO
     - 0
     - [29:0] LEVEL
   * - +0x14
     - REGULATOR_OUTSTANDING
     - RO
     - 0
     - [10:0] OUTSTANDING
   * - +0x18
     - REGULATOR_REFUSALS
     - RO
     - 0
     - [31:0] REFUSALS

Offset +0x1C is reserved. STATS_CLEAR in cycle *c* also sets every
REFUSALS of every port to zero at the end of cycle *c*, so afterwards they
hold exactly the refusals whose decision cycle is *c* or later.

Statistics
----------

Counter *c* of port *p* is at 0x0300 + 0x20 * *p* + 4 * *c*. Counters are
32 bits, RO, reset to 0 and wrap. They lag their events by a few cycles, so
compare them with your model once the port is idle.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - *c*
     - Name
     - Counts
   * - 0
     - ACCEPTED
     - non-NOP request headers decided
   * - 1
     - PERMITTED
     - permitted requests
   * - 2
     - DENIED
     - requests denied by the access decision (SOURCE, PARTITION,
       TRANSLATE, NO_MATCH, STRADDLE or PERMISSION)
   * - 3
     - MALFORMED
     - malformed headers
   * - 4
     - FABRIC_ERROR
     - permitted requests answered with FABRIC_ERROR, counted when their
       last fabric response arrives
   * - 5
     - RESPONSES
     - response headers sent on ``tx_flit``
   * - 6
     - REFUSED
     - permitted requests refused by their regulator (reason RATE)

A write to STATS_CLEAR (0x0380, WO) with bit 0 set clears every counter of
every port.

Each port places its statistics events at its boundary one cycle after they
occur. A decision's event is at the boundary two cycles after its decision
cycle. A fabric error is at the boundary three cycles after the cycle in which
the request's last fabric response (the R beat with RLAST or the B, whichever
comes later) is taken, because R and B are registered on entry and the
request's state is updated from the registered beat. Response headers are
counted as they retire. In every cycle the two oldest headers that have left
on ``tx_flit`` and not yet retired retire, counting those whose flit leaves in
that cycle, so a flit of three or four headers retires over two cycles. A
response header is at the boundary in the cycle after it retires. An event at
the boundary in cycle *t* is added at the end of cycle *t* + 1, so a read with
its setup phase in cycle *k* returns the events at the boundary up to cycle
*k* - 2. A read in the cycle that a counter changes returns the value before
the change. STATS_CLEAR in cycle *c* clears the counters at the end of cycle
*c*, discards every event at the boundary before cycle *c*, and keeps every
event from cycle *c* on, so the counters afterwards hold exactly the events at
the boundary from cycle *c* on. ACCEPTED is always PERMITTED + DENIED +
MALFORMED + REFUSED once the port is idle. A refused request counts as neither
PERMITTED nor DENIED, and its decision event is at the boundary in the same
cycle as it would be for a denied one.

Violation log entry
===================

A log entry is 192 bits (``log_entry_t``) and is read as six 32-bit words,
word *k* holding bits [32k+31:32k]. Bits [127:0] hold the fields of release
1.0 at the same places, and the translation fields are in words 4 and 5.

.. list-table::
   :header-rows: 1
   :widths: 16 16 8 60

   * - Bits
     - Field
     - Width
     - Meaning
   * - [11:0]
     - ``rtag``
     - 12
     - Requester tag
   * - [17:12]
     - ``stream``
     - 6
     - Stream
   * - [21:18]
     - ``reason``
     - 4
     - Reason code 1 to 9 or 12
   * - [28:22]
     - ``region``
     - 7
     - Logged region index, 0 when ``region_hit`` is 0
   * - [29]
     - ``region_hit``
     - 1
     - 1 for STRADDLE and PERMISSION
   * - [38:30]
     - ``length``
     - 9
     - Length
   * - [90:39]
     - ``addr``
     - 52
     - Byte address as received
   * - [94:91]
     - ``opcode``
     - 4
     - Opcode as received
   * - [102:95]
     - ``partition``
     - 8
     - Partition
   * - [114:103]
     - ``source``
     - 12
     - Source ID
   * - [116:115]
     - ``port``
     - 2
     - Port 0 to 3
   * - [127:117]
     - reserved
     - 11
     - Zero
   * - [167:128]
     - ``xlat_page``
     - 40
     - Start page that the regions judged (see below)
   * - [173:168]
     - ``window``
     - 6
     - Index of the translating window, 0 when ``window_hit`` is 0
   * - [174]
     - ``window_hit``
     - 1
     - 1 when a window translated the request
   * - [191:175]
     - reserved
     - 17
     - Zero

On a port with translation enabled, ``window_hit`` is 1 and ``xlat_page`` is
the translated start page when a window hits, whatever the reason of the
entry, so the entry shows the address that the regions judged even after a
later commit has moved the window. When no window hits (a TRANSLATE entry, or
a SOURCE or PARTITION entry whose request no window hits) ``window_hit``,
``window`` and ``xlat_page`` are 0. On a port with translation disabled,
``window_hit`` and ``window`` are 0 and ``xlat_page`` is the received start
page (``addr`` bits [51:12]). In a malformed entry all three are 0.

Latency and throughput
======================

The block must meet these targets.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - Requirement
   * - Throughput
     - Each port sustains at least 97% of offered load over 100,000 cycles,
       under random mixes of 64-256 byte reads, writes and atomics, 20% of them
       violating, an AXI model with 400-cycle mean latency and reordering, and
       a table commit every 5,000 cycles.
   * - Latency at zero load
     - No more than 10 cycles from flit in to AR or AW valid for a permitted
       request. No more than 14 cycles from flit in to response out for a
       fault with nothing earlier pending on its stream.
   * - Violation flood
     - When one port violates on every request, the other three ports keep at
       least 97% throughput, and no log entry is lost before the log fills.
   * - Commits
     - A committed table governs new requests within 8 cycles. Commit-done is
       raised only after every request checked under the old epoch has
       retired.
   * - Regulator conformance
     - Over every interval of *T* cycles, the beats that one regulator
       accepts never exceed RATE x *T* / 2\ :sup:`16` + BURST, counted by
       decision cycle.
   * - No over-policing
     - A tenant offered the throughput mix at several times its rate, under a
       regulator with a BURST of at least 6 beats, is accepted at least 97% of
       RATE x *T* / 2\ :sup:`16` beats over 100,000 cycles.
   * - Isolation
     - On a port where one tenant offers up to 1.5 requests per cycle, at most
       one per cycle on each of its ordered streams, far above its rate or its
       limit of outstanding reads, and two other tenants offer the throughput
       mix at up to 0.1 requests per cycle each, these two keep at least 97%
       of their offered load over 100,000 cycles under the AXI model of the
       throughput target, and their faults still meet 14 cycles. The target
       applies while the flits offered to the port need at most 0.95 intake
       cycles per cycle by the rule of `Intake rate`_, with the response link
       taking a flit in every cycle.

The other targets hold unchanged with regulators enabled, also at the largest
RATE. The isolation target is bounded by the intake because a tenant that
sends 1.5 requests per cycle in header flits of four already needs 0.75 intake
cycles per cycle, so beyond the bound the other tenants' share depends on how
their requests are packed. Under the isolation load a header flit can wait in
the receive buffer behind those of the flooding tenant, so there the fault
latency is counted from the credit pulse of the header flit less its zero-load
lag of 2 cycles (see `Decision cycle`_). The cycles in which other response
flits leave are not counted.

For throughput, request flits are offered and response flits taken at 0.81
flits per cycle per port (50 GB/s at 480 MHz). The AXI subordinate raises
ARREADY, AWREADY and WREADY with a probability of 0.8 each, drawn on its own in
every cycle, and presents a due R or B beat with the same probability. The
violation flood target uses these conditions on the ports that do not flood,
and a flooding port is offered a flit in every cycle with its response flits
taken in every cycle. At a lower ready rate an AXI channel can bind first (see
`Intake rate`_). For example, half 64-byte reads and half 64-byte writes at
0.81 flits per cycle need 0.54 AR transfers and 0.54 W beats per cycle.

Latency is counted from the cycle of the header flit's handshake on
``rx_flit`` (cycle 0) to the first cycle of AWVALID or ARVALID, or of
``tx_valid`` with the response header flit, with ``tx_ready`` high. It is
measured on a request alone in its header flit in any slot, with the data flit
of a write following its header flit at once, and on a permitted read in slot
2 or 3 behind denied one-line writes whose data flits follow back to back.
The AW of a write also waits for the write's own data (see `Channel
rules`_), so a write whose data flits come after those of other headers of its
flit is not presented before the cycle after its last data flit's handshake.
With many data flits ahead of it, for example behind three three-line writes,
that is later than the stage budget below. At zero load its AW is valid by the
later of its stage-budget cycle and 2 cycles after the credit pulse of its last
data flit.

The stage budget below applies to the first pair of slots (0 and 1) of a
header flit. The second pair (2 and 3) runs one cycle behind. The translation
stage is always present, also on a port with translation disabled, so the
latency never depends on configuration.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Stage
   * - 0
     - Flit handshake, flit registered at the head of the receive buffer
       when the buffer is empty
   * - 1
     - Unpack all four slots, malformed checks, geometry. The first pair is
       registered for the translation, the second pair in the unpacker's own
       register
   * - 2
     - Window compare, lowest-index select, translated start page, window hit
       and index registered, epoch taken and counted
   * - 3
     - Identity check and region compare on the translated pages, regulator
       lookup, hit, cover, grant and governing regulator registered
   * - 4
     - Priority resolution within each group of 16 regions (of the 128),
       group winner and its level registered
   * - 5
     - Priority resolution across the groups, regulator check, decision and
       reason registered
   * - 6
     - Tracker intake, tag, lines or fault slot taken, violation record
       registered at the port boundary
   * - 7
     - Order-list set read with the lane of each way, AR or AW queue write
   * - 8
     - Order-list lookup and append, context write, head and successor bits
       registered for the slot state, AR or AW output register

Empty slots are skipped, so the cycles above apply to the first pair of
headers of a flit, counting only slots that are not NOP. The second pair
follows one cycle behind. AR or AW is valid at cycle 9 for the first two
headers and at cycle 10 for the third and fourth, so a lone request is at
cycle 9 in any slot. The 10-cycle target has no cycle left for a further
stage. A fault with nothing earlier pending on its key is eligible at cycle 9
and its response header flit is valid by cycle 12 when it is one of the first
two headers of its flit. As the third or fourth header it is eligible at
cycle 10 and valid by cycle 13.

The regulator lookup and check share cycles 3 and 5 with the region check, so
the regulators add no cycle. A refused request is answered like any other
fault, by cycle 12 or 13, and an accepted one reaches AR or AW at cycle 9 or
10.

In cycle 4 a region wins its group when every other hit of the group is
behind it in a pairwise order, in which the higher ``priority_level`` is
ahead and the lower index on equal levels. The region table registers this
order and the levels from the active bank in every cycle, so both are those
of the compare cycle's table. In cycle 5 the group winners are compared by
level in every pair, the lower group ahead on equal levels.

Intake rate
-----------

A port's intake has three limits, and each binds on its own:

* one request flit per cycle through the receive buffer, header or data;
* two header checks per cycle;
* one AR, one AW and one W beat per cycle on its AXI5 manager.

The unpacker takes a whole header flit from the head of the receive buffer in
one cycle. A flit with one or two headers is checked in that cycle. A flit
with three or four headers is checked over two cycles, the third and fourth
header from the unpacker's own register in the second cycle, while the head of
the receive buffer moves on to the flit behind it. A data flit therefore never
waits for the header checks of its own header flit. A header flit never shares
a check cycle with the second pair of the flit ahead, so a header flit that
directly follows one with three or four headers waits exactly one cycle at
zero load.

A flit accepted while the receive buffer is empty, and its head is empty or
leaving in that cycle, is at the head in the next cycle. Any other flit is
written to the buffer, and the buffer moves one flit to the head in every
cycle in which the head is empty or leaving. When no AXI channel binds, a
header flit with one or two headers and *D* data flits therefore takes 1 + *D*
cycles, and one with three or four headers takes the larger of 2 and 1 + *D*
cycles.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Traffic
     - Binding limit
   * - Reads only, four headers per flit
     - AR, one permitted read per cycle (two header checks per cycle when
       most are denied, one header flit every two cycles)
   * - Writes of one line, four headers per flit
     - Flits, four writes per five cycles. W runs at 0.8 beats per cycle
   * - Reads and writes of one line, two of each in every flit of four
       headers
     - Flits, four requests per three cycles
   * - Reads and writes of one line, four headers per flit, each a read or
       a write at random
     - Flits. A flit without a write still takes two cycles, so a header
       flit takes 3.0625 cycles on average and a link that offers a flit in
       every cycle is taken at 0.98 flits per cycle
   * - Throughput mix of `Latency and throughput`_
     - Flits. The link's 0.81 flits per cycle is below every limit
   * - Requests that cross a page
     - AR for reads, two bursts per read. Flits for writes, because a write
       has one data flit per line and never more bursts than lines

The unpacker also stops when it has too few decision queue credits for every
header of the flit. It holds one credit for each entry of the decision queue
(``DqDepth``), spends one for every header of a flit when it takes the flit,
and gets one back for every entry that leaves the queue. A credit therefore
covers a header from the unpacker's own register through the check pipeline
to its release from the queue, and the queue never overflows. The credits run
out when the tracker waits for a tag, read line, fault slot or order-list
entry (see `Flow control and freedom from deadlock`_). This is flow control,
not an intake limit.

A data flit leaves the head of the receive buffer when the write data buffer
takes it, so a stalled W channel holds back the flits behind it, header flits
included, once the write data buffer is full. Data flits enter the write data
buffer in framing order, before or after the decisions of their headers reach
the bridge. The bridge takes decisions in request order and handles the
``dcount`` entries of each one only when they are in the buffer. It presents
them as W beats for a permitted request and drops them for a denied or
malformed one. The AW of a permitted write or atomic is presented only after
its last data flit is in the write data buffer.

A flit holds its credit until it leaves the head of the receive buffer, and
the credit returns in the next cycle. A data flit that waits at the head for
the write data buffer therefore still holds its credit. A header flit that
the unpacker takes in the cycle after its handshake returns its credit one
cycle later, and a header flit with three or four headers never holds a
credit during its second pair, because that pair is checked from the
unpacker's own register.

Ordering and pick rate
----------------------

The responses of one key leave in order, and a key whose next responses are
complete drains at one response per cycle. The merger picks the successor of a
response in the cycle that response is emitted, so a single stream of 64-byte
writes is not limited by its ordering.

The merger picks at most two eligible slots per cycle, and never more than the
response queue can take. The room of the queue less the emissions in flight
is registered, and a pick spends that figure less the picks of the cycle
before, which are then in their emission stage. A pick therefore sees the room
freed by the packer one cycle late, and a successor that is dropped in its
emission stage holds its room until it leaves that stage. The queue holds 16
responses, so the budget holds back a pick only when the queue is nearly full,
and the link then limits the rate anyway.

When more slots are eligible than the pick can take, its sources take turns to
go first, but a slot that became eligible at its order-list lookup always goes
ahead of a successor. The third and fourth header of a flit become eligible in
the cycle that the successor of a header of the first pair is picked, and this
keeps them within the stage budget. A complete successor that is not picked
waits in a queue of its own.

Flow control and freedom from deadlock
======================================

The block assumes that the link layer drains response flits independently of
anything in the block (``tx_ready`` is eventually high) and that the AXI5
subordinates answer every transaction. Under these assumptions every accepted
request is answered.

A response may leave once it is complete and, for an ordered request, once
the responses of every earlier request of its key have left. The oldest request
of each key therefore always completes. A denied, refused or malformed one is complete
at once, and a permitted one when the fabric answers. The fabric always
answers, for these reasons:

* R and B are accepted in every cycle.
* An AW is presented only when all the write's data is inside the block, so a
  write on AXI never waits for a link that has stalled. One stalled link cannot
  leave an AW open at a shared subordinate and block the writes of other ports.
* W never waits for AW. W bursts follow AW order, and every write whose AW has
  been presented has its data in the block. When the write data buffer is
  full, the data of older writes drains on W and frees it, and the data of
  the newest write then enters.

Tags, read lines, fault slots and order-list entries are taken in decision
order and freed when responses leave. No request holds a resource that an older
request of its key is waiting for, and a request that waits for an entry waits
only for older keys of its set and of the overflow table, which complete by the
argument above.

The response of a port's oldest request does not wait long on an idle link.
Once a request is the oldest one outstanding on its port, every data flit it
declares has been accepted and, for a permitted request, every R beat and B
response it expects has arrived, the port leaves ``tx_valid`` low in at most 12
cycles with ``tx_ready`` high before it hands over that response header flit.
The count starts no earlier than 2 cycles before the credit pulse of the
request's header flit, because that flit can wait in the receive buffer behind
data flits, also behind those of requests that have already been answered.
Cycles in which another flit leaves are not counted, because data flits of
older responses and responses of other keys may leave first. The 12 cycles are
the zero-load path of a lone fault from its header flit handshake to
``tx_valid`` (see `Latency and throughput`_), in which the credit pulse comes 2
cycles after the handshake. ``make formal`` checks the bound for malformed and
permitted requests, counted from the header flit's handshake, within the depth
of its response proof. The bound is reached there, since a bound of 11 fails.

No such count is given for any other response that may leave. It can wait
longer behind requests and responses ahead of it on its port.

The port stops taking requests, in decision order, when the next decided
request needs a tag, read lines, a fault slot or an order-list way and none is
free. The receive buffer then fills and the link is held off through
``rx_ready`` and the credits. Reaching this takes ``NumTags`` permitted
requests, ``NumReadLines`` read lines or ``NumFaultSlots`` (2,048) waiting
faults and refusals outstanding on one port, or a full order-list table,
which needs at least 40 live ordered keys with nine or more of them in one
set (see `Order-list table`_). Only in these cases can a fault wait for a fabric response that its
own key does not require. Fairness between tenants of one link under such
overload is not provided.

The port also stops taking flits when the write data buffer is full and the
data flit at the head of the receive buffer cannot enter it. Header flits
behind that data flit wait too, so a denied or malformed header can wait for
W beats of older permitted writes, and its fault or poison response follows
WREADY. It still progresses. Every entry of the write data buffer belongs to
a header that the unpacker took earlier, and that header's decision reaches
the bridge by the argument above. The entry at the buffer's head then either
leaves as a W beat or is dropped. A write at the buffer's head has all its
data flits in the buffer when it is full, so its AW is presented and the
subordinate accepts the beat. Each W beat accepted or entry dropped frees one
entry, and the data flit at the head of the receive buffer then enters.

A fault slot is held from the decision until the response leaves, which for
an ordered request is after the responses of every earlier request of its
key. The fault slots are sized for two denied or refused requests per cycle
held for such an order wait of up to about 1,000 cycles behind fabric
requests. One key drains at most one response per cycle, so a requester that
sends more than one denied or refused request per cycle on one ordered stream
backs up into the fault slots without bound. That is a stated limit of the
block. When the fault slots run out, the port's intake stops for every tenant
of the link until slots free, as above. The bandwidth regulators keep one
tenant from taking the fabric bandwidth of the others, but not from
exceeding this limit.

Protocol model findings
=======================

The ordering and commit protocol of one port is model-checked by two Murphi
models (``make model``, described in the Protocol models document beside them). The message
model covers decisions, fabric responses in any order, local faults, order
lists, commits and commit-done. The pipeline model follows the tracker and
merger cycle by cycle with their tables and the stated bypasses. Both pass at
their sizes (two sources on one stream folded onto one set with one way, two
tags, one fault slot, two lines, four epochs). With one set, the overflow table
of the order-list table is the same as further ways of that set, so it is not
modelled on its own.

The pipeline model reads the keys and tails of a set in the cycle before the
lookup, as the register files do, lays the writes of the two cycles in between
over the row, and reads the sets of a waiting pair again before it looks up.
It found no fault in that scheme. To stay within its time limit it writes
COMMIT only while exactly one header is in flight, so at cycle level the
commit rules are checked with at most one request in an older epoch. The
message model writes COMMIT at any point.

The models found two faults in the design as first written:

* A fault on an idle key waited behind unrelated fabric responses when every
  way of its set held another key with a slow request. The fix is that a
  fault whose key has no list in a full set is answered without a list, and
  later requests of that set that find no way of their own key wait for that
  fault's response, not for the fabric (see `Order-list table`_). A permitted
  request that finds its set full still stops intake. The overflow table
  later moved both cases out to a full set and a full overflow table.
* When a list's last slot is emitted in the cycle after a later request of the
  same key has looked up its way, and before that request appends, the list
  was freed under the request, which then never became head. The merger avoids
  this because the way lookup and the append happen in the same cycle, and an
  append in the cycle its list's tail is emitted is forwarded.

The models also fixed these rules, which the tests rely on:

* A successor becomes head at the end of the cycle its predecessor is
  emitted, so one list emits at most one slot per cycle. The merger picks the
  successor in that same cycle, so a list whose responses are complete emits
  one slot in every cycle. Whether the successor is complete is checked one
  cycle later, in its emission stage. One that is not is dropped there, and
  its done event queues it later like that of any other head.
* When both lanes of one cycle carry the same new key, lane 1 joins the list
  that lane 0 creates.
* A tag is freed when its response header leaves, and each read line when its
  data flit leaves. The AXI ID can be reused then, because every response of
  the tag has arrived.
* An accepted COMMIT clears COMMIT_DONE, and a refused COMMIT changes nothing,
  including COMMIT_DONE.
* Unordered faults take a fault slot like ordered ones.
