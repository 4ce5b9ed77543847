==========================
Finback-SpTA interface
==========================

Finback-SpTA is a sparse tensor algebra engine with four clusters of
fibertree stream primitives. Software places jobs in two submission rings in
memory (urgent and normal), rings a doorbell through the AXI4-Lite slave, and
collects one completion record per job from a completion ring. The engine
reads descriptors, tensors and dense operands through its AXI4 master and
writes results and records through the same port. Everything software and
the memory system see is given here, and the units behind the ports are
described in *Finback-SpTA architecture*.

Ports
=====

The top level is ``fb_top``. It has one clock and one reset. In the text
below, AXI signals are named by their channel and function (``ARVALID``,
``RREADY``) where the port is clear from the context.

.. list-table::
   :header-rows: 1
   :widths: 30 8 10 52

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 533 MHz in the reference flow (1.876 ns)
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``s_axil_awaddr_i``
     - in
     - 16
     - Register write address
   * - ``s_axil_awprot_i``
     - in
     - 3
     - Ignored
   * - ``s_axil_awvalid_i``, ``s_axil_awready_o``
     - in, out
     - 1
     - Write address handshake
   * - ``s_axil_wdata_i``
     - in
     - 32
     - Write data
   * - ``s_axil_wstrb_i``
     - in
     - 4
     - Ignored, every write writes the whole register
   * - ``s_axil_wvalid_i``, ``s_axil_wready_o``
     - in, out
     - 1
     - Write data handshake
   * - ``s_axil_bresp_o``
     - out
     - 2
     - OKAY (0) or SLVERR (2)
   * - ``s_axil_bvalid_o``, ``s_axil_bready_i``
     - out, in
     - 1
     - Write response handshake
   * - ``s_axil_araddr_i``
     - in
     - 16
     - Register read address
   * - ``s_axil_arprot_i``
     - in
     - 3
     - Ignored
   * - ``s_axil_arvalid_i``, ``s_axil_arready_o``
     - in, out
     - 1
     - Read address handshake
   * - ``s_axil_rdata_o``
     - out
     - 32
     - Read data
   * - ``s_axil_rresp_o``
     - out
     - 2
     - OKAY (0) or SLVERR (2)
   * - ``s_axil_rvalid_o``, ``s_axil_rready_i``
     - out, in
     - 1
     - Read data handshake
   * - ``m_axi_awid_o``
     - out
     - 6
     - Write class (0 normal, 1 urgent)
   * - ``m_axi_awaddr_o``
     - out
     - 48
     - Write burst address
   * - ``m_axi_awlen_o``
     - out
     - 8
     - Beats minus one, at most 7
   * - ``m_axi_awsize_o``
     - out
     - 3
     - Always 5 (32 bytes)
   * - ``m_axi_awburst_o``
     - out
     - 2
     - Always INCR (1)
   * - ``m_axi_awlock_o``, ``m_axi_awcache_o``, ``m_axi_awprot_o``
     - out
     - 1, 4, 3
     - Always 0
   * - ``m_axi_awqos_o``
     - out
     - 4
     - 1 for the urgent class, 0 for the normal class
   * - ``m_axi_awvalid_o``, ``m_axi_awready_i``
     - out, in
     - 1
     - Write address handshake
   * - ``m_axi_wdata_o``
     - out
     - 256
     - Write data
   * - ``m_axi_wstrb_o``
     - out
     - 32
     - Byte strobes
   * - ``m_axi_wlast_o``
     - out
     - 1
     - Last beat of a burst
   * - ``m_axi_wvalid_o``, ``m_axi_wready_i``
     - out, in
     - 1
     - Write data handshake
   * - ``m_axi_bid_i``, ``m_axi_bresp_i``
     - in
     - 6, 2
     - Write response
   * - ``m_axi_bvalid_i``, ``m_axi_bready_o``
     - in, out
     - 1
     - Write response handshake
   * - ``m_axi_arid_o``
     - out
     - 6
     - Read tag (0 to 63)
   * - ``m_axi_araddr_o``, ``m_axi_arlen_o``, ``m_axi_arsize_o``,
       ``m_axi_arburst_o``
     - out
     - 48, 8, 3, 2
     - As for the write address channel
   * - ``m_axi_arlock_o``, ``m_axi_arcache_o``, ``m_axi_arprot_o``,
       ``m_axi_arqos_o``
     - out
     - 1, 4, 3, 4
     - As for the write address channel
   * - ``m_axi_arvalid_o``, ``m_axi_arready_i``
     - out, in
     - 1
     - Read address handshake
   * - ``m_axi_rid_i``, ``m_axi_rdata_i``, ``m_axi_rresp_i``, ``m_axi_rlast_i``
     - in
     - 6, 256, 2, 1
     - Read data
   * - ``m_axi_rvalid_i``, ``m_axi_rready_o``
     - in, out
     - 1
     - Read data handshake
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, driven from a flop

Clock and reset
===============

The block has a single clock domain, so a reset always resets the whole
block. ``rst_ni`` is applied asynchronously and released through a two-flop
synchronizer. While ``rst_ni`` is low, and until the synchronized reset is
released, every ready and valid output is low (``s_axil_awready_o``,
``s_axil_wready_o``, ``s_axil_bvalid_o``, ``s_axil_arready_o``,
``s_axil_rvalid_o``, ``m_axi_awvalid_o``, ``m_axi_wvalid_o``,
``m_axi_bready_o``, ``m_axi_arvalid_o``, ``m_axi_rready_o``) and ``irq_o`` is
low. The synchronized release takes effect at the second rising edge of
``clk_i`` after ``rst_ni`` rises. The readies of the AXI4-Lite slave and
``m_axi_rready_o`` and ``m_axi_bready_o`` are registers that the reset
clears, and they rise one edge after the release.
Counting the rising edges of ``clk_i`` from the rise of ``rst_ni``, each port
first takes a transfer as the table gives. A transfer offered on the slave
from the rise of ``rst_ni`` is taken at the fourth edge and not at the third.
These counts hold when ``rst_ni`` rises at least the recovery time of the
synchronizer's first flop before the first edge. A rise inside that window
may be taken one edge later, and then every edge count in this section and
in `Reads`_ and `Writes`_ is one larger (release at edge 3, readies high
after edge 4, first transfer at edge 5).

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Ready
     - First high after edge
     - First transfer at edge
   * - ``s_axil_awready_o``, ``s_axil_wready_o``, ``s_axil_arready_o``
     - 3
     - 4
   * - ``m_axi_rready_o``, ``m_axi_bready_o``
     - 3
     - 4

A reset in mid-traffic abandons all jobs, queued requests and transactions in
flight. Registers return to their reset values, and no record is written for
an abandoned job. The AXI interconnect on both ports must be reset together
with the block, because responses to transactions issued before the reset must
not arrive after it. Memory contents, including the rings, are untouched.

AXI4-Lite slave
===============

The slave serves one read and one write at a time. A write takes effect at
the clock edge at which the later of its address and data is accepted (they
may come in either order or together), and its response is valid from that
edge. Read data is valid from the first edge after the read address
handshake, one edge later than a write response. The next write or read is accepted after the response handshake.
Address bits [1:0] and ``s_axil_wstrb_i`` are ignored. Registers have no read
side effects.

An address that is not in the register map returns SLVERR. A write to it
changes nothing, and a read returns 0. A write to a read-only register is
ignored and returns OKAY.

AXI4 master
===========

All bursts use 32-byte beats (``AxSIZE`` = 5), ``INCR`` bursts of one to eight
beats, and never crosses a 256-byte boundary. Burst addresses are multiples of
32. ``AxLOCK``, ``AxCACHE`` and ``AxPROT`` are 0. ``AxQOS`` is 1 for a request
of the urgent class and 0 for the normal class.

Reads
-----

``ARID`` is the tag of the burst. The read engine owns 64 tags, so at most 64
reads are in flight. Each class holds at most 56 tags, so eight always stay
for the other class, and the urgent class's reads other than ring entries hold
at most 52. Four tags are kept for urgent ring-entry reads: no other read
takes a tag unless, after it, four tags are free or held by urgent ring-entry
reads. Which tag numbers serve which class is not fixed. A data stream holds
at most 16 tags at a time. The cap does not apply to ring-entry reads and
descriptor bursts. ``RREADY`` is high in every cycle after the third rising
edge of ``clk_i`` from the rise of ``rst_ni`` (see `Clock and reset`_), because each
tag has room reserved in the reorder buffer. Responses may arrive in any order
across IDs.

Writes
------

``AWID`` is the class (0 normal, 1 urgent), so the responses of one class
arrive in order. At most 64 bursts of each ``AWID``, 128 in all, wait for
their responses at a time. A burst is staged whole before its address is
issued, and at most two bursts have W beats outstanding at a time, so an
urgent burst waits behind at most 16 normal W beats. The bursts of one write stream are
issued in address order. Between streams of one class the order is free.
W beats follow the order of the addresses. A burst's first W beat may be sent before, with or after its
address. An error response to a data burst is reported to the command
processor in the first cycle after it in which the DMA reports no read
error, whatever the pending-completion buffers of either class hold.
``BREADY`` is high after the third rising edge of ``clk_i`` from the rise
of ``rst_ni`` (see `Clock and reset`_), except in a cycle in which such a report
waits behind a read error, and a read error is reported once per read
burst, so ``BREADY`` is low for at most as many cycles in a row as read
bursts report an error.

All beats of a data write have all strobes set, except the last beat of an
array, whose strobes cover exactly the array's remaining bytes (elements times
element size, counted from the array's start). A summary beat and a record
beat have all strobes set.

Gather reads
------------

A GATHER read stream takes the references that arrive at its DMA gather
input and reads one row for each DATA reference r, at address + r x stride,
of the stream's row length. The row's bursts follow the rules above (whole
beats, split at 256-byte boundaries), and they are issued in reference
order. Rows land in the stream's GATHER region one after another, each
starting where the previous one ended and wrapping from the region's last
line to its first. EMPTY references, stops and done are taken and produce
no read. A row is issued only when its region has room for it, counting
every row issued and not yet freed by the scanner that reads it. A row
that does not lie inside the stream's length is a stream error, and no
read is issued for it. Gather reads count against the stream's 16 tags and
its class's limits like fill reads, and an urgent job's gathers are urgent
traffic.

Responses
---------

``RRESP`` or ``BRESP`` of SLVERR or DECERR is an error. EXOKAY is treated as
OKAY. The effect depends on the transaction.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Transaction with an error response
     - Effect
   * - Ring entry or descriptor read
     - The job ends with STATUS_FETCH
   * - Data read of a running job
     - The job ends with STATUS_READ
   * - Data read of a job that has already ended
     - Dropped
   * - Data write
     - The job ends with STATUS_WRITE
   * - Summary write
     - Reported in the job's record as STATUS_WRITE, unless the job already
       carries another error
   * - Completion record write
     - Fatal error

Priority
--------

When both classes have an address ready in the same cycle, the urgent one is
issued, on AR and on AW alike, so each freed read tag goes to a waiting
urgent read first. Within a class, command reads and writes (ring entries,
descriptors, summaries and records) go ahead of data reads and writes, a
ring-entry read goes ahead of a descriptor read, and data streams of one
class share the channel round robin. An address already presented with
``AxVALID`` stays on the channel until ``AxREADY``, as AXI requires, so an
urgent address can wait behind one normal address.

Registers
=========

Registers are 32 bits wide at byte offsets on the AXI4-Lite slave. Bits not
listed read as 0 and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 14 44

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0xFB5A0101
     - Block identifier and release
   * - 0x004
     - CAPABILITY
     - RO
     - 0x00004044
     - Sizes of this build
   * - 0x008
     - CONTROL
     - RW
     - 0x00000000
     - Ring fetch enable
   * - 0x00C
     - STATUS
     - RO
     - 0x00000000
     - Fatal error and busy flags
   * - 0x010
     - INT_STATUS
     - W1C
     - 0x00000000
     - Interrupt causes
   * - 0x014
     - INT_ENABLE
     - RW
     - 0x00000000
     - Interrupt mask
   * - 0x018
     - URGENT_CLUSTERS
     - RW
     - 0x00000008
     - Clusters owned by the urgent class
   * - 0x01C
     - WDOG_LIMIT
     - RW
     - 0x000F4240
     - Watchdog limit in cycles (1,000,000)
   * - 0x020
     - FATAL_ADDR_LO
     - RO
     - 0x00000000
     - Address of the failed record write, bits [31:0]
   * - 0x024
     - FATAL_ADDR_HI
     - RO
     - 0x00000000
     - Address of the failed record write, bits [47:32] in [15:0]
   * - 0x028
     - CYCLES
     - RO
     - 0x00000000
     - Free-running cycle counter, wraps
   * - 0x040
     - NQ_BASE_LO
     - RW
     - 0x00000000
     - Normal ring base, bits [31:5] (bits [4:0] read as 0)
   * - 0x044
     - NQ_BASE_HI
     - RW
     - 0x00000000
     - Normal ring base, bits [47:32] in [15:0]
   * - 0x048
     - NQ_SIZE
     - RW
     - 0x00000000
     - Normal ring size
   * - 0x04C
     - NQ_HEAD
     - RO
     - 0x00000000
     - Next normal entry the block reads
   * - 0x050
     - NQ_TAIL
     - RW
     - 0x00000000
     - Normal doorbell
   * - 0x060 to 0x070
     - UQ_BASE_LO, UQ_BASE_HI, UQ_SIZE, UQ_HEAD, UQ_TAIL
     - as NQ
     - 0x00000000
     - Urgent ring, same layout as the normal ring
   * - 0x080
     - CQ_BASE_LO
     - RW
     - 0x00000000
     - Completion ring base, bits [31:5] (bits [4:0] read as 0)
   * - 0x084
     - CQ_BASE_HI
     - RW
     - 0x00000000
     - Completion ring base, bits [47:32] in [15:0]
   * - 0x088
     - CQ_SIZE
     - RW
     - 0x00000000
     - Completion ring size
   * - 0x08C
     - CQ_HEAD
     - RW
     - 0x00000000
     - Software's consumer index
   * - 0x090
     - CQ_TAIL
     - RO
     - 0x00000000
     - Next record slot the block writes
   * - 0x0C0 + 4c
     - CLUSTER_STATUS[c]
     - RO
     - 0x00000000
     - State of cluster c (0 to 3)

Every other offset is unmapped.

Register fields
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Register
     - Bits
     - Field
   * - ID
     - [7:0]
     - Minor release number (1). A minor release only adds to what
       software sees. Release 1.1 adds bitvector levels
   * -
     - [15:8]
     - Major release number (1). A new major release changes what
       software sees incompatibly
   * -
     - [31:16]
     - Block identifier (0xFB5A). Software identifies the block by these
       bits alone
   * - CAPABILITY
     - [3:0]
     - Number of clusters (4)
   * -
     - [7:4]
     - Tiles per cluster (4)
   * -
     - [15:8]
     - Read tags (64)
   * - CONTROL
     - [0]
     - ``enable``: ring entries are fetched only while set
   * - STATUS
     - [0]
     - ``fatal``: a record write failed, held until reset
   * -
     - [1]
     - ``normal_busy``: the normal ring holds unread entries, or a normal
       job is between its entry read and the publication of its record
   * -
     - [2]
     - ``urgent_busy``: the same for the urgent class
   * - INT_STATUS, INT_ENABLE
     - [0]
     - ``normal_done``: a normal record was published
   * -
     - [1]
     - ``urgent_done``: an urgent record was published
   * -
     - [2]
     - ``job_error``: a record with a status other than STATUS_OK was
       published
   * -
     - [3]
     - ``fatal``: a record write failed
   * - URGENT_CLUSTERS
     - [3:0]
     - Bit c set: cluster c runs only urgent jobs. Bit c clear: cluster c
       runs only normal jobs
   * - WDOG_LIMIT
     - [31:0]
     - Idle cycles after which a running job ends with STATUS_TIMEOUT. 0
       disables the watchdog
   * - NQ_SIZE, UQ_SIZE, CQ_SIZE
     - [4:0]
     - log2 of the number of entries. A value above 16 is stored as 16. A
       write clears the ring's HEAD and TAIL
   * - NQ_HEAD, UQ_HEAD
     - [15:0]
     - Index of the next entry the block reads
   * - NQ_TAIL, UQ_TAIL
     - [15:0]
     - Index one past the last entry software has written
   * - CQ_HEAD
     - [15:0]
     - Index of the next record software will read
   * - CQ_TAIL
     - [15:0]
     - Index of the slot the next record goes to
   * - CLUSTER_STATUS[c]
     - [0]
     - ``busy``: a job is running on the cluster
   * -
     - [1]
     - ``urgent``: the running job is of the urgent class
   * -
     - [7:4]
     - ``job``: number of the running job

Ring indices count entries and are held modulo the ring size. Bits of HEAD,
TAIL and the written index above log2 of the size read as 0. ``irq_o`` is
``|(INT_STATUS & INT_ENABLE)`` registered, so it follows a change of either
register by one cycle. CLUSTER_STATUS fields other than ``busy`` read as 0
while ``busy`` is clear.

Rings
=====

A submission ring is an array of 2^SIZE entries of 32 bytes at its base
address. It is empty when HEAD equals TAIL and holds at most 2^SIZE - 1
entries. Software writes entries at TAIL and then writes the new TAIL (the
doorbell). While CONTROL.enable is set the block reads the entries from HEAD
up to TAIL, up to four ahead of the loader, and advances HEAD as each entry's
data arrives, so software may reuse a slot as soon as HEAD has passed it.
Software must not move TAIL past HEAD. Clearing CONTROL.enable stops further
entry reads. Entry reads requested before the clear, at most four a class,
may still be presented on AR. Their entries, and those already read, go on
to completion.

The completion ring is an array of 2^CQ_SIZE records of 32 bytes. The block
writes the record of a job at CQ base + 32 x CQ_TAIL and waits for its write
response. For a response taken in cycle B (``BVALID`` and ``BREADY`` high),
CQ_TAIL holds the advanced index from B + 2, INT_STATUS holds the record's
interrupt bits one cycle later, from B + 3, and ``irq_o`` follows in B + 4.
Software that sees an interrupt bit or ``irq_o`` therefore finds CQ_TAIL
already past the record. The ring is full when (CQ_TAIL + 1) mod 2^CQ_SIZE
equals CQ_HEAD, and no record is written while it is full. Software reads
records from CQ_HEAD onward and writes CQ_HEAD to release them.

Writes to BASE_LO, BASE_HI and SIZE of any ring are ignored while
CONTROL.enable is set. With enable clear they take effect at once, also for a
job that is still in the block. A SIZE write drops the ring's unread
entries, which get no record, and entries already read still run (see
`Where requests meet`_). Unread entries keep their class busy, so to move a
ring software clears enable, writes the SIZE of each submission ring that
still holds unread entries, and waits until STATUS shows both classes idle
before it writes the new placement.

Memory layouts
==============

All layouts are little endian. Word n of a structure occupies bytes 4n to
4n + 3, and each structure starts on a 32-byte boundary.

Ring entry
----------

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Word
     - Field
     - Description
   * - 0
     - ``desc_addr_lo``
     - Descriptor address, bits [31:0]. Bits [4:0] are ignored
   * - 1
     - ``desc_addr_hi``
     - Descriptor address, bits [47:32] in [15:0]
   * - 2
     - ``desc_len``
     - Descriptor length in bytes
   * - 3
     - ``tag``
     - Copied to the record
   * - 4
     - ``user``
     - Not used by the block
   * - 5 to 7
     -
     - Zero, ignored

Descriptor
----------

A descriptor is a 32-byte header followed by ``entries`` configuration
entries of 8 bytes each, so ``desc_len`` must be 32 + 8 x ``entries``.

.. list-table:: Descriptor header
   :header-rows: 1
   :widths: 10 12 22 56

   * - Word
     - Bits
     - Field
     - Description
   * - 0
     - [2:0]
     - ``clusters``
     - Number of clusters the job uses, 1 to 4
   * -
     - [9:3]
     -
     - Zero, ignored
   * -
     - [11:10]
     - ``vtype``
     - Value type of the job (BF16 0, INT16 1, FP32 2, INT32 3), for
       software only. Each unit takes its types from its own registers
   * -
     - [15:12]
     - ``flags``
     - Zero, ignored
   * -
     - [31:16]
     - ``magic``
     - 0xFB5A
   * - 1
     - [31:0]
     - ``entries``
     - Number of configuration entries, at most 4096
   * - 2
     - [31:0]
     - ``summary_addr_lo``
     - Summary address, bits [31:0]. Bits [4:0] are ignored
   * - 3
     - [15:0]
     - ``summary_addr_hi``
     - Summary address, bits [47:32]
   * - 4 to 7
     -
     -
     - Zero, ignored

.. list-table:: Descriptor entry
   :header-rows: 1
   :widths: 10 12 22 56

   * - Word
     - Bits
     - Field
     - Description
   * - 0
     - [15:0]
     - ``addr``
     - Configuration address {unit[5:0], register[9:0]}
   * -
     - [29:16]
     -
     - Zero, ignored
   * -
     - [31:30]
     - ``cluster``
     - Logical cluster, below ``clusters``
   * - 1
     - [31:0]
     - ``data``
     - Register value

Entries are applied in descriptor order, so a later write to the same
register wins.

Summary
-------

The summary holds one 32-byte beat per logical cluster c, at summary address
+ 32c. Word 3w + a holds the element count of array a of writer w.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Word
     - Element count
   * - 0, 1, 2
     - Writer 0: segment, coordinate and value arrays
   * - 3, 4, 5
     - Writer 1: segment, coordinate and value arrays
   * - 6, 7
     - Zero

The counts of a disabled writer are zero. A summary is written for each job
that started, whatever its status, and its counts are exact only for
STATUS_OK (see also Cluster SINKS in `Unit registers`_). For another status
a count is the writer's reported count of the cycle before the end (E - 1
for an end in E), which covers the elements whose words were appended to
the level buffer by E - 2. Words appended from
E - 1 until the flush in E + 3 are not counted, so such a count can be a few
words short of what the level buffer and memory hold.

Bitvector level
---------------

A bitvector level of dimension DIM, from 1 to 65,536, stores each fiber as a
mask of W = ceil(DIM / 64) words of 64 bits. Fiber r occupies words r x W to
r x W + W - 1 of the mask array, and bit i of its word w is set when
coordinate 64w + i is present. Bits at or above DIM in a fiber's last word
are zero. The level keeps the segment array of a compressed level, so
seg[r + 1] - seg[r] is the number of set bits of fiber r. The element with
the k-th set bit of fiber r, counted from 0 in increasing coordinate order,
has position seg[r] + k, which is its reference and its index in a value
array stored as for a compressed level.

The mask array takes the place of the coordinate array. It is placed with
the CRD register, filled and drained by the same read and write streams,
and counted in 32-bit entries, two for each mask word, in CRD_CAP, in the
writer's reported count and in the summary. Word w of the mask array is
entries 2w (bits [31:0]) and 2w + 1 (bits [63:32]), so the array occupies
8 x W bytes a fiber in memory.

For example, a level of DIM 70 (W = 2) with fibers {3, 64, 69} and {} has
segment array ``[0, 3, 3]`` and mask words ``0x0000000000000008``,
``0x0000000000000021``, ``0x0000000000000000`` and
``0x0000000000000000``. A writer reports 8 entries for its mask array.

Completion record
-----------------

.. list-table::
   :header-rows: 1
   :widths: 10 12 22 56

   * - Word
     - Bits
     - Field
     - Description
   * - 0
     - [31:0]
     - ``tag``
     - From the ring entry. Zero when the ring entry could not be read
   * - 1
     - [3:0]
     - ``status``
     - Job status code
   * -
     - [8]
     - ``cls``
     - Class (0 normal, 1 urgent)
   * -
     - [15:12]
     - ``job``
     - Job number, 0 to 15, held by no other job from this job's
       descriptor read until its record is published. Zero for a job that
       never started (STATUS_FETCH and STATUS_DESCRIPTOR). A started job
       can also have number 0, so only ``status`` tells the two apart
   * -
     - [31:16]
     - ``err_unit``
     - Unit that reported the error: [5:0] configuration unit id, [9:8]
       logical cluster. Zero when no unit reported it
   * - 2
     - [31:0]
     - ``err_addr_lo``
     - Error address, bits [31:0]
   * - 3
     - [15:0]
     - ``err_addr_hi``
     - Error address, bits [47:32]
   * - 4
     - [31:0]
     - ``err_info``
     - Error detail, by status
   * - 5
     - [31:0]
     - ``cycles``
     - Cycles from the job's start to its end. Zero for a job that never
       started
   * - 6, 7
     -
     -
     - Zero

Bits of word 1 not listed are zero.

Job status
----------

.. list-table::
   :header-rows: 1
   :widths: 8 22 40 30

   * - Code
     - Name
     - Cause
     - Error fields
   * - 0
     - STATUS_OK
     - The job finished
     - All zero
   * - 1
     - STATUS_DESCRIPTOR
     - A header or configuration check failed
     - diagnostic only
   * - 2
     - STATUS_FETCH
     - Error response to the ring entry or descriptor read
     - ``err_addr``
   * - 3
     - STATUS_READ
     - Error response to a data read
     - ``err_addr``
   * - 4
     - STATUS_WRITE
     - Error response to a data or summary write
     - ``err_addr``
   * - 5
     - STATUS_STREAM
     - A primitive saw a token its rules forbid
     - ``err_unit``, ``err_info``
   * - 6
     - STATUS_OVERFLOW
     - A writer's array passed its capacity, or a merge-accumulator's spill
       its SPILL region
     - ``err_unit``, ``err_info``
   * - 7
     - STATUS_TIMEOUT
     - Watchdog
     - none

A record reports the first error of its job. When several errors arise in
the same cycle, which one is reported is free.

Error fields
------------

``err_addr`` holds, for STATUS_FETCH, STATUS_READ and STATUS_WRITE, the
address of the burst that received the first error response (for a summary
write, the address of the failed summary beat). When several bursts of a job
fail, this is, for data reads and writes, the burst whose error response
reaches the port first. The beats of a descriptor are taken in address
order, so for a descriptor it is the lowest-addressed failing burst.
``err_addr`` is zero for STATUS_OK, STATUS_STREAM, STATUS_OVERFLOW and
STATUS_TIMEOUT.
``err_info`` holds, for STATUS_STREAM and STATUS_OVERFLOW reported by a
writer, the read streams unit or another primitive, the stream error code
in bits [2:0]. ``err_unit`` and ``err_info`` are zero for STATUS_READ,
STATUS_WRITE and STATUS_TIMEOUT. For STATUS_DESCRIPTOR every error field,
and for STATUS_FETCH ``err_unit`` and ``err_info``, are diagnostic only and
carry no value that software may rely on.

Stream error codes
------------------

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Name
     - Cause
   * - 1
     - SERR_RESERVED
     - A token with control code 3 (at a DMA gather input, reported by the
       read streams unit), or an EMPTY token on a coordinate input of an
       intersect unit, the dropper or the merge-accumulator
   * - 2
     - SERR_STOP
     - Stops that disagree in level between paired inputs, a stop against a
       done, a stop the unit cannot raise or lower further, a stream whose
       structure differs from its partner's (a value unit's operands, a
       writer's values against its coordinates, a reference against its
       coordinate), or a higher stop or done inside an open fiber where the
       unit needs its S0 first (dropper inner input, reducer, writer with
       ``mask`` set). At the
       merge-accumulator, an S1 inside an open fiber, or S2, S3 or done
       inside an open group. At every input, and at a reducer's output, a
       stream without stops that holds more than one DATA or EMPTY token
       (see `Tokens`_)
   * - 3
     - SERR_REGION
     - A read at or past the end of its region, a merge-accumulator
       coordinate at or above ``columns`` in dense mode, or a gather
       reference whose row does not lie inside its dense array (reference
       times stride plus row length above the stream's length). The read
       streams unit (21) reports the last. In bitvector modes, a scanner
       fiber of which fewer set bits than its segment pair gives have been
       emitted once its last word is consumed, a set bit at or above DIM
       that a scanner reaches before the pair's count, a mask word that the
       scanner still needs past its region or tile, and a coordinate at or
       above DIM at a writer with ``mask`` set. Mask words past a fiber's
       last needed set bit are never needed, so they may lie past the region
   * - 4
     - SERR_ORDER
     - A coordinate not above its predecessor in the same fiber, at an
       intersect or union input, a writer's coordinate input or the
       merge-accumulator's coordinate input
   * - 5
     - SERR_TYPE
     - A value unit whose operand types mix float and integer, an EMPTY
       token on a writer's coordinate input, or an enabled scanner or writer
       mode that the unit does not support
   * - 6
     - SERR_OVERFLOW
     - A writer array past its capacity, or a merge-accumulator spill past
       the room of its SPILL region
   * - 7
     - SERR_PAIR
     - A merge-accumulator coordinate token whose value token differs in kind
       (DATA or EMPTY against a stop or done, stops of different levels, done
       against anything but done)

A unit that reports a stream error stops consuming, and the job ends with
STATUS_STREAM, or STATUS_OVERFLOW for code 6. The output arrays of a job that
ends with any status other than STATUS_OK are not specified.

Job life cycle
==============

A job passes through the stages below. Each class has its own front end
(entry read, descriptor read, checks and shadow load), so the two classes
load jobs independently. Within a class, jobs are read and loaded in ring
order. A loaded job starts as soon as its clusters are free, so a later job
of the class on other clusters can start before it.

#. **Entry read.** The front end reads each entry from HEAD up to TAIL as a
   one-beat command read of its class, up to four entries ahead of the
   load, and advances HEAD as each entry arrives. Reading does not wait
   for the job ahead to load. Entries already read are loaded even after
   CONTROL.enable is cleared.
#. **Descriptor read.** The header is read, then the entries in bursts. The
   header checks are made as soon as the header arrives, and a failed one
   rejects the job with STATUS_DESCRIPTOR at once. A ``desc_len`` that no
   descriptor can have (below 32, not 32 plus a multiple of 8, or above
   32 + 8 x 4096) rejects the job from its ring entry with
   STATUS_DESCRIPTOR, and the descriptor is not read.
#. **Allocation.** The job takes the lowest-numbered run of ``clusters``
   consecutive clusters owned by its class whose shadow configuration is
   free. Runs do not wrap from cluster 3 to cluster 0. Logical cluster c is
   physical cluster base + c. The job waits here while no such run exists.
#. **Load.** The shadow configuration of each allocated cluster is reset to
   the idle image in one cycle, and the entries are applied one a cycle.
#. **Check.** An entry with a logical cluster out of range, or a failed
   configuration check after the last entry, rejects the job with
   STATUS_DESCRIPTOR. The shadow copies are released unused and the ring
   goes on. The findings of a cluster, the ring checks (code 14) included,
   become final at the time given in `Configuration checks`_, counted from
   the cycle in which the write reaches the cluster. The check stage waits
   47 cycles after it issues the last entry, or the clear for a descriptor
   without entries, one cycle past the time at which the findings reach
   it (*Finback-SpTA architecture*, "Unit boundaries"), and then samples
   every cluster of the job once. A job therefore
   never starts on a shadow copy whose check has not finished, and a last
   entry that fails any check rejects it.
#. **Start.** When none of the allocated clusters has a running job, the shadow
   configuration becomes active in all of them in one cycle and the job's
   DMA streams start. A start taken in cycle S acts at the clusters in
   S + 3 and at the DMA in S + 4. Starts are taken one a cycle, urgent
   first, then the job with the lower base cluster.
#. **Run.**
#. **End.** A job ends when all enabled sinks of its clusters have seen done
   and all its write streams have written their arrays with all write
   responses received, or at its first error, or at the watchdog limit. A
   write stream's arrays are written when its final array count has reached
   the DMA and every burst of it has been sent and answered. For a job that
   ends in cycle E, its clusters are flushed and its DMA requests not yet
   issued and its reads still in flight are discarded, in the same cycle,
   E + 3. The flush also clears the writers' array counts and final flags,
   and no count of the ended job reaches a write stream of the next job,
   even one that starts on the same writer array in E + 1. Read bursts of
   the job granted up to that cycle may still appear on AR one cycle later.
   Their data is dropped like that of any discarded read and never reaches
   a tile. The clusters are free for
   the next job from the cycle after the end, and its start reaches them
   after the flush. This is the same for every end, normal or not. The end
   conditions and the stream errors of the clusters are evaluated from
   S + 6 for a start taken in S. The DMA counts the job busy with its
   writes not done from S + 2 until the stream tables of all its clusters
   are copied or the job is discarded. The end of the copy reaches the
   command processor in S + 24. A cluster with
   no enabled sink counts as done, so a job without sinks (a descriptor
   with no entries, for example) ends in S + 24.
#. **Completion.** When the job's discarded reads have all returned and
   its sent write bursts have their responses, the summary is written and its responses awaited, then the record is written
   and its response awaited, and then CQ_TAIL advances, and INT_STATUS is set
   one cycle later (see `Rings`_).

A job rejected before it started (STATUS_FETCH or STATUS_DESCRIPTOR) passes
from the stage that failed directly to completion, without a summary. It
takes a pending-completion entry like any other job, and its front end waits
for one. HEAD advances past an entry whose read failed, so the ring goes on.

Urgent latency
--------------

The read of the ring entry named by an urgent doorbell is presented on AR at
most 10 cycles after the doorbell's write data handshake, whatever the normal
class is doing, plus the cycles in which these addresses wait for
``ARREADY``:

* one read address of either class that was already presented
* the urgent ring-entry reads of earlier doorbells that are queued ahead of
  it, at most three
* one read address of either class presented in the cycle after each of
  those entry reads is taken for AR

This holds while fewer than four urgent entries are read and not yet taken
for loading. It therefore holds for back-to-back doorbells, and while an
earlier urgent job loads, waits for clusters or runs with its fills holding
every tag they may take. A doorbell that moves TAIL by several entries gets
this bound for the first of them, and its further entries are read every
second cycle after it, each also after the ``ARREADY`` wait of the entry read
ahead of it. The stages are listed in *Finback-SpTA architecture*.

Checks
------

A descriptor is rejected with STATUS_DESCRIPTOR when any of these holds:

* ``desc_len`` differs from 32 + 8 x ``entries``, or ``entries`` exceeds 4096
* ``magic`` differs from 0xFB5A
* ``clusters`` is 0, or larger than the longest run of consecutive clusters
  that the class owns
* an entry names a logical cluster at or above ``clusters``
* an entry writes an address outside the configuration map, or a value that
  the map marks as a descriptor error
* a check of a cluster's shadow configuration fails (see `Configuration
  checks`_)

A job waiting at allocation is checked again against its class's longest run
whenever URGENT_CLUSTERS is written, and rejected if it no longer fits. The
outcome of the write for every other job is given in `Where requests meet`_.

Watchdog
--------

A running job has one watchdog counter. It counts the cycles in which no token
moves through the crossbar of any of the job's clusters and no address or data
beat of the job moves on the AXI master, and returns to 0 in any cycle in
which one does, seeing that movement two cycles after it happens. It stops counting, and never ends the job, once all sinks of
the job have seen done and its writes are done, so a finished job whose end is
held (see `Completion and pending buffers`_) is never timed out. When the
counter reaches or passes WDOG_LIMIT the job ends with STATUS_TIMEOUT within
four further cycles. The counter is compared with the register's current
value in each cycle, so a limit lowered below a running job's count ends
that job. WDOG_LIMIT must exceed the longest legal stall, which
*Finback-SpTA architecture* bounds.

Completion and pending buffers
------------------------------

Each class has a pending-completion buffer of two entries. A job takes an
entry when it ends, and frees it when its record is published. A job whose
class buffer is full cannot end: it keeps its clusters until an entry frees,
while the other class is not held. After a fatal error entries free without
a record (see `Fatal error`_). Records of one class are published in the
order their jobs ended. The completion engine takes one job at a time. When
it is free, it takes the oldest ended urgent job if that job's reads and
writes are done, and otherwise the oldest ended normal job on the same
condition, and it writes that job's summary and record before it takes
another. An urgent record can therefore wait behind a normal record that a
full completion ring holds.

A full completion ring holds record writing of both classes. Clusters are
still freed at job end, and each class goes on ending jobs until its pending
buffer is full.

Fatal error
-----------

An error response to a record write sets STATUS.fatal and INT_STATUS.fatal,
and stores the record's address in FATAL_ADDR. INT_STATUS.fatal is set again
in every cycle until reset, so a write of 1 cannot clear it. CQ_TAIL does not
advance. From then until reset no further ring entry read is requested and no
summary or record is written. Entry reads requested before the fatal error,
at most four a class, may still be presented on AR. Their entries, and those
already read, are still loaded and run. Every job
that ends, the failed one included, leaves its pending-completion buffer
without a summary or record, so it frees its clusters and later jobs are not
held. A class's busy bit in STATUS clears once these jobs are done, unless
its ring still holds entries that were not read.

Configuration space of a cluster
================================

Each unit register of a cluster has a 16-bit configuration address {unit[5:0],
register[9:0]}, written through descriptor entries. Each cluster holds a
shadow copy, loaded by a job, and an active copy, used by the running job. The
idle image, to which a load first resets the shadow copy, has all registers at
0, except the crossbar selects, which are 0x3F (unrouted). A write to an
address that is not in the tables below, or to one of their reserved
registers, is a descriptor error. Unlisted bits of a register are ignored,
but software must write them as 0: release 1.1 gave writer CTRL bit 4 a
meaning that release 1.0 ignored.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - Unit id
     - Unit
     - Registers
   * - 0 to 3
     - Scanner 0 to 3
     - 0 CTRL, 1 SEG, 2 CRD, 3 VAL, 4 DIM
   * - 4, 5
     - Writer 0, 1
     - 0 CTRL, 1 SEG, 2 CRD, 3 VAL, 4 SEG_CAP, 5 CRD_CAP, 6 VAL_CAP, 7 DIM
   * - 6, 7
     - Intersect 0, 1
     - 0 CTRL
   * - 8, 9
     - Repeater 0, 1
     - 0 CTRL
   * - 10
     - Dropper
     - 0 CTRL
   * - 11, 12
     - Value unit 0, 1
     - 0 CTRL
   * - 13, 14
     - Reducer 0, 1
     - 0 CTRL
   * - 15
     - Merge-accumulator
     - 0 CTRL, 1 SPILL
   * - 16
     - Crossbar
     - d (0 to 39): source of destination d
   * - 17 to 20
     - Tile 0 to 3
     - 2r: region r base, 2r + 1: region r kind and size (r from 0 to 7)
   * - 21
     - Read streams
     - 8s + n for stream s (0 to 15), n as below
   * - 22
     - Write streams
     - 4s + n for stream s (0 to 7), n as below
   * - 23
     - Ring stop
     - l (0 to 7): mode of lane l
   * - 24
     - Cluster
     - 0 SINKS

Unit registers
--------------

An array location ({tile, region}) is written as [1:0] tile and [4:2]
region.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Register
     - Bits
     - Field
   * - Scanner CTRL
     - [0]
     - ``enable``
   * -
     - [3:1]
     - ``mode``: COMPRESSED 0, DENSE 1, CMP_VALUE 2, DENSE_VAL 3, LOOKUP 4,
       GATHER 5, BITVECTOR 6, BV_VALUE 7
   * -
     - [5:4]
     - ``root``: OFF 0, ONCE 1, PER_TOKEN 2, 3 a descriptor error if enabled
   * -
     - [6]
     - ``out0_en``: coordinate output used (reserved in LOOKUP mode, which has
       no coordinate output)
   * -
     - [7]
     - ``out1_en``: reference or value output used
   * -
     - [8]
     - ``val_wide``: value entries are 32 bits, else 16 bits
   * - Scanner SEG, CRD, VAL
     - [4:0]
     - Array location. CRD locates the mask array in BITVECTOR and
       BV_VALUE modes
   * - Scanner DIM
     - [31:0]
     - Dimension of a dense or bitvector level, or the row length of a
       GATHER scanner in values
   * - Writer CTRL
     - [0]
     - ``enable``
   * -
     - [2:1]
     - ``mode``: WRITE_CRD 0, WRITE_CRD_VAL 1, WRITE_DENSE 2, 3 a descriptor
       error if enabled
   * -
     - [3]
     - ``val_wide``: value entries are 32 bits, else 16 bits
   * -
     - [4]
     - ``mask``: the coordinate array is a bitvector mask (see `Bitvector
       level`_). With mode WRITE_DENSE it is check 20
   * - Writer SEG, CRD, VAL
     - [4:0]
     - Array location
   * - Writer SEG_CAP, CRD_CAP, VAL_CAP
     - [31:0]
     - Capacity of the array in memory, in elements. A mask array counts
       two elements a word
   * - Writer DIM
     - [31:0]
     - Dimension of the bitvector level that the writer stores with
       ``mask`` set, 1 to 65,536
   * - Intersect CTRL
     - [0]
     - ``enable``
   * -
     - [1]
     - ``union``: union, else intersection
   * -
     - [2], [3], [4]
     - ``crd_en``, ``ref0_en``, ``ref1_en``: outputs used
   * - Repeater CTRL
     - [0]
     - ``enable``
   * - Dropper CTRL
     - [0]
     - ``enable``
   * -
     - [1], [2]
     - ``outer_en``, ``inner_en``: outputs used
   * - Value unit CTRL
     - [0]
     - ``enable``
   * -
     - [2:1]
     - ``op``: MUL 0, ADD 1, MAX 2, MIN 3
   * -
     - [4:3]
     - ``a_type``: BF16 0, INT16 1, FP32 2, INT32 3
   * -
     - [6:5]
     - ``b_type``, coded as ``a_type``
   * - Reducer CTRL
     - [0]
     - ``enable``
   * -
     - [2:1]
     - ``op``: ADD 1, MAX 2, MIN 3. MUL (0) is a descriptor error if enabled
   * -
     - [3]
     - ``int``: INT32 arithmetic, else FP32
   * -
     - [4]
     - ``empty_zero``: an empty fiber gives +0, else nothing
   * - Merge CTRL
     - [0]
     - ``enable``
   * -
     - [1]
     - ``mode``: SORTED 0, DENSE 1
   * -
     - [2]
     - ``int``: INT32 arithmetic, else FP32
   * -
     - [13:3]
     - ``columns``: row length in dense mode, 1 to 1024
   * -
     - [14], [15]
     - ``crd_en``, ``val_en``: outputs used
   * - Merge SPILL
     - [4:0]
     - Array location of the SPILL region (sorted mode)
   * - Ring stop lane l
     - [1:0]
     - ``mode``: OFF 0, PASS 1, EJECT 2, INJECT 3 (see `Ring stop`_)
   * - Crossbar d
     - [5:0]
     - Source index (0 to 31), 0x3F for unrouted. 32 to 62 are a
       descriptor error
   * - Tile region base (2r)
     - [9:0]
     - Region base in lines of four words (32 bytes)
   * - Tile region kind and size (2r + 1)
     - [10:0]
     - Region size in lines, up to 1024
   * -
     - [18:16]
     - ``kind``: OFF 0, INPUT 1, OUTPUT 2, GATHER 3, SPILL 4.
       5 to 7 are a descriptor error
   * - Cluster SINKS
     - [1:0]
     - Bit w: writer w is a sink of the job. Software sets the bit of every
       enabled writer. A writer left out is waited for only when a write
       stream drains one of its arrays. Otherwise the job can end before
       it, and its summary counts are not specified, also for STATUS_OK
   * -
     - [2]
     - Gather sink: every routed DMA gather input is a sink of the job

.. list-table:: Read stream s, register 8s + n
   :header-rows: 1
   :widths: 10 22 68

   * - n
     - Bits
     - Field
   * - 0
     - [31:0]
     - Address, bits [31:0], a multiple of 32
   * - 1
     - [15:0]
     - Address, bits [47:32]
   * - 2
     - [31:0]
     - Length in bytes. For a GATHER stream, the size of the dense array
       that its rows are read from
   * - 3
     - [1:0]
     - ``kind``: OFF 0, FILL 1, GATHER 2, 3 a descriptor error
   * -
     - [3:2], [6:4]
     - Destination tile and region
   * - 4
     - [7:0]
     - Gather source: [0] the DMA gather input (0 or 1) whose references
       the stream reads. Bits [7:1] are reserved (code 11 when set)
   * - 5
     - [15:0]
     - Gather row length in bytes, a multiple of 32
   * - 6
     - [31:0]
     - Gather row stride in bytes, a multiple of 32
   * - 7
     -
     - Reserved

.. list-table:: Write stream s, register 4s + n
   :header-rows: 1
   :widths: 10 22 68

   * - n
     - Bits
     - Field
   * - 0
     - [31:0]
     - Address, bits [31:0], a multiple of 32
   * - 1
     - [15:0]
     - Address, bits [47:32]
   * - 2
     - [0]
     - ``enable``
   * -
     - [1]
     - ``writer``: writer whose array the stream writes
   * -
     - [3:2]
     - ``array``: segment 0, coordinate 1, value 2, 3 a descriptor error if
       enabled
   * -
     - [5:4], [8:6]
     - Source tile and region
   * - 3
     -
     - Reserved

A fill stream copies the beats that cover its address range, from the
address rounded down to a multiple of 32 to the end rounded up, into an
input region from the region's start. A write stream drains an output region
to memory from its address onward, in bursts that end at 256-byte
boundaries, as the writer fills it, and finishes when the writer's count of
that array is final. It takes exactly ceil(n / 8) words from the region for
an array of n bytes, so the last beat of an array can hold fewer than four
words. That beat's bytes past the array are strobed off and driven as zero.
An output region must hold at least 8 lines (256 bytes) when its array can
outgrow it, because a burst is written only when it is whole. A smaller region that its array can outgrow would hold its writer for
ever, so the configuration check rejects it (code 12).

The write drain also relies on the placement rules below, which the
configuration check enforces (codes 16 to 19). A writer uses the segment and
coordinate arrays in WRITE_CRD and WRITE_CRD_VAL mode and the value array in
WRITE_CRD_VAL and WRITE_DENSE mode. An array can outgrow its region when its
capacity times its element size exceeds the region's size in bytes. Segment
and coordinate entries take 4 bytes, and values 4 bytes with ``val_wide`` set
and 2 bytes without it.

* The writer that an enabled write stream names is enabled and uses the
  array that the stream names, and the stream's source tile and region are
  the location of that array.
* An array is named by at most one enabled write stream.
* An OUTPUT region holds at most one array that an enabled writer uses.
* An array that an enabled writer uses and that can outgrow its region is
  named by an enabled write stream.

When several of them fail, the lowest code is reported, as for every
check. A stream whose source region is not an OUTPUT region therefore gives
code 9 rather than 16, and an array without a stream in an OUTPUT region
under 8 lines that it can outgrow gives code 12 rather than 19. The rules
hold within one cluster, because a write stream drains a writer of its own
cluster.

Crossbar numbering
------------------

Each destination selects one source. A source selected by several
destinations is a fork.

.. list-table:: Sources
   :header-rows: 1
   :widths: 20 80

   * - Index
     - Source
   * - 2u, 2u + 1
     - Scanner u (0 to 3): coordinate output, reference or value output
   * - 8 + 3u to 10 + 3u
     - Intersect u (0, 1): coordinate, ref0, ref1
   * - 14 + u
     - Repeater u
   * - 16, 17
     - Dropper: outer, inner
   * - 18 + u
     - Value unit u
   * - 20 + u
     - Reducer u
   * - 22, 23
     - Merge-accumulator: coordinate, value
   * - 24 + l
     - Ring stop, eject of lane l (0 to 7)

.. list-table:: Destinations
   :header-rows: 1
   :widths: 20 80

   * - Index
     - Destination
   * - u
     - Scanner u (0 to 3): reference input
   * - 4 + 2w, 5 + 2w
     - Writer w (0, 1): coordinate, value
   * - 8 + 4u to 11 + 4u
     - Intersect u (0, 1): crd0, ref0, crd1, ref1
   * - 16 + 2u, 17 + 2u
     - Repeater u (0, 1): reference, repeat signal
   * - 20, 21
     - Dropper: outer, inner
   * - 22 + 2u, 23 + 2u
     - Value unit u (0, 1): a, b
   * - 26 + u
     - Reducer u
   * - 28, 29
     - Merge-accumulator: coordinate, value
   * - 30 + l
     - Ring stop, inject of lane l (0 to 7)
   * - 38, 39
     - DMA gather inputs 0, 1

Ring stop
---------

The clusters are joined by a ring of eight lanes. Lanes 0 to 3 run up, from
cluster c to cluster (c + 1) mod 4, and lanes 4 to 7 run down, from cluster
c to cluster (c + 3) mod 4. Clusters are physical here. The lanes that leave
cluster c arrive at its neighbour, and the ring closes between clusters 3
and 0. Each lane has a mode at each stop:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Mode
     - Lane l at the stop
   * - OFF
     - Unused. Nothing is taken from the arriving lane and nothing is sent
   * - PASS
     - Tokens that arrive are sent on toward the next stop
   * - EJECT
     - Tokens that arrive leave the ring at crossbar source 24 + l. Nothing
       is sent
   * - INJECT
     - Tokens of crossbar destination 30 + l are sent toward the next stop.
       Nothing is taken from the arriving lane

A stream goes in at one stop (INJECT), passes the stops between (PASS) and
leaves at the stop where it ends (EJECT), always in its lane's direction.
Each lane segment (the link between two neighbouring stops) carries at most
one stream, and every lane keeps its order. A lane of a four-cluster job may
therefore carry two streams on disjoint segments. A token valid at crossbar
destination 30 + l of a cluster in cycle t is valid at crossbar source 24 + l
of the cluster h stops further on in cycle t + 3h, unless a stop or the
ejecting crossbar holds it back, and every lane moves one token a cycle
under any pattern of backpressure. Tokens are never lost, duplicated or
reordered, and a stalled lane holds no other lane.

The stops and the links between them belong to the jobs that run on their
clusters. A job may use a link only when both of its clusters belong to the
job. In a job of n clusters at base b, lane l of logical cluster c may
therefore be PASS or INJECT on an up lane only if c + 1 < n, and PASS or
EJECT on an up lane only if c > 0, with the roles swapped for a down lane.
The exception is a job of four clusters, for which the ring is a full
circle: lanes leaving logical cluster 3 upward arrive at logical cluster 0,
and lanes leaving logical cluster 0 downward arrive at logical cluster 3. A
job of one cluster leaves every lane OFF. A lane that is PASS at all four
stops of a four-cluster job carries nothing and is accepted.

A flush of a cluster empties its stop, sets its lanes to OFF and empties the
links that arrive at it or leave it, in one cycle. Because a job's clusters
are flushed together and its lanes never leave its run, this empties
exactly the job's own stops and links. The stops of other clusters, and the
tokens on their lanes, are untouched.

Configuration checks
--------------------

The shadow copy of each cluster is checked for the cases below. The
record's ``err_info`` carries the check code in bits [31:24] and the indices
concerned in bits [23:0], for diagnosis only. When several checks fail, the
lowest code is reported, and within a code the first failing item in the
order given in `Check findings`_.

A write to an address outside the configuration map (code 1) is found as
it is written, and the first one is kept until the next clear. Every other
check is made by a walk over the shadow copy that starts again after each
write and each clear of the copy. For a write or clear that reaches the
cluster's shadow copy in cycle W, two cycles after the command processor
issues it, the findings are final in cycle W + 42 and hold until the next
write or clear.
In cycles W + 1 to W + 41 the cluster reports no finding, code 1 included.
This holds for every item, whichever step of the walk checks it. The ring
checks use the lane modes of the neighbouring clusters as they stand, so a
write to a neighbour's lanes reaches them within three cycles, without a
new walk.

A new walk keeps nothing of the walk that it replaces. A clear at the start
of a new load therefore drops all findings of the earlier one. A reset leaves the idle image with
no walk running, and the idle image passes every check. A flush touches
neither the shadow copy nor its walk. A load that stops part way (a fetch
error or a logical cluster out of range) leaves its walk to finish on the
partial copy. Its findings are never sampled, and the next load clears
the copy.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Code
     - Check
   * - 1
     - A write to an address outside the configuration map
   * - 2
     - A region other than OFF that passes the end of its tile (base + size
       above 1024 lines)
   * - 3
     - Two regions of one tile that overlap, neither of them OFF or of size 0
   * - 4
     - An enabled unit with an input that it uses set to unrouted. A scanner
       uses its input unless its root mode is ONCE. A writer uses its
       coordinate input unless its mode is WRITE_DENSE, and its value input
       unless its mode is WRITE_CRD. The ring stop uses the inject
       destination of each INJECT lane. Other units, the merge-accumulator
       included, use all their inputs
   * - 5
     - An enabled unit output that no destination selects. The outputs of
       the repeater, value unit and reducer are always enabled, the others
       have enable bits. The eject source of an EJECT lane is an enabled
       output
   * - 6
     - A route from a source number above 31
   * - 7
     - A FILL read stream whose length exceeds its region's size in bytes
   * - 8
     - A FILL read stream whose region is not an INPUT region
   * - 9
     - An enabled write stream whose region is not an OUTPUT region
   * - 10
     - A gather function that does not fit the others. The cases are: a
       GATHER read stream whose destination is not a GATHER region, whose
       row length is 0, not a multiple of 32 or above its region's size in
       bytes, whose stride is not a multiple of 32, or whose address plus
       length passes 2^48; two GATHER read streams with one gather source
       or one destination region; a routed DMA gather input that no GATHER
       read stream reads; a GATHER read stream whose gather input is
       unrouted; a GATHER region that no GATHER read stream fills,
       or that no enabled GATHER scanner reads; a scanner in GATHER mode
       whose root mode is not OFF, whose VAL array is not in a GATHER
       region, or whose row (DIM values, rounded up to whole lines) differs
       from the row length of the stream that fills its region, or whose
       reference input selects another source than the gather input of
       that stream; and two GATHER scanners on one region
   * - 11
     - A reserved value marked in the tables above
   * - 12
     - An OUTPUT region of size 0, an array of an enabled writer placed in a
       region that is not an OUTPUT region, or such an array in an OUTPUT
       region under 8 lines whose capacity times element size exceeds the
       region
   * - 13
     - An enabled merge-accumulator in dense mode with ``columns`` of 0 or
       above 1024, or in sorted mode with a SPILL location that is not a
       SPILL region of size 1 or more
   * - 14
     - A ring lane that uses a link outside the job, or whose ends
       disagree. A stop sends on a lane in PASS or INJECT mode and receives
       in PASS or EJECT mode. A sending stop whose next stop is not in the
       job or does not receive fails, and so does a receiving stop whose
       previous stop is not in the job or does not send. So does a route to
       inject destination 30 + l of a lane that is not INJECT, or from eject
       source 24 + l of a lane that is not EJECT
   * - 15
     - An array of an enabled scanner that its mode reads, placed in a region
       that is not an INPUT region. COMPRESSED and BITVECTOR read SEG and
       CRD, CMP_VALUE and BV_VALUE read SEG, CRD and VAL, DENSE_VAL and
       LOOKUP read VAL, and DENSE reads no array
   * - 16
     - An enabled write stream whose source tile and region differ from the
       location of the array that its ``writer`` and ``array`` fields name,
       or whose named writer is disabled or in a mode that does not write
       that array (WRITE_CRD writes SEG and CRD, WRITE_CRD_VAL all three and
       WRITE_DENSE only VAL)
   * - 17
     - Two enabled write streams that name one array (the same ``writer``
       and ``array``)
   * - 18
     - An OUTPUT region that holds two or more arrays that enabled writers
       use
   * - 19
     - An array that an enabled writer uses and that can outgrow its region,
       with no enabled write stream that names it (see `Unit registers`_)
   * - 20
     - A bitvector unit out of range: an enabled scanner in BITVECTOR or
       BV_VALUE mode, or an enabled writer with ``mask`` set, whose DIM is 0
       or above 65,536, and an enabled writer with ``mask`` set in mode
       WRITE_DENSE

Check findings
--------------

The table gives, for each code, the unit reported in ``err_unit`` and the
two index fields of ``err_info``. Items of a code are taken in the order of
the rows, and within a row in the order of the last column. A port is the
position of the input or output among those of its unit, as numbered in
`Crossbar numbering`_ (0 for a unit with one).

.. list-table::
   :header-rows: 1
   :widths: 7 25 20 20 28

   * - Code
     - Unit
     - Bits [23:16]
     - Bits [15:0]
     - Order
   * - 1
     - Unit field of the address
     - 0
     - The address
     - First such write
   * - 2
     - Tile t
     - 0
     - Region
     - t, then region
   * - 3
     - Tile t
     - Region b
     - Region a, below b
     - t, then a, then b
   * - 4
     - Unit of the input
     - Destination
     - Port
     - Destination
   * - 5
     - Unit of the output
     - Source
     - Port
     - Source
   * - 6
     - Crossbar
     - Source number
     - Destination
     - Destination
   * - 7, 8
     - Read streams
     - 0
     - Stream
     - Stream
   * - 9
     - Write streams
     - 0
     - Stream
     - Stream
   * - 10
     - Read streams
     - Case: 0 region, 1 row length, 2 stride, 3 address plus length,
       4 gather source shared, 5 region shared, 6 gather input unrouted
     - Stream
     - Stream, then case
   * -
     - Crossbar (a routed gather input that no stream reads)
     - Source number
     - Destination 38 + g
     - g
   * -
     - Tile t (a GATHER region)
     - Case: 0 not filled, 1 not read
     - Region
     - t, then region, then case
   * -
     - Scanner u in GATHER mode
     - Case: 0 root mode, 1 VAL region, 2 row, 3 region shared,
       4 reference source
     - 0
     - u, then case
   * - 11
     - Scanner u, then writer w, then reducer u
     - 0
     - 0
     - Unit
   * -
     - Tile t (region kind)
     - 0
     - Region
     - t, then region
   * -
     - Read streams (kind 3), then read streams (gather source bits)
     - 0, then 1
     - Stream
     - Stream
   * -
     - Write streams (array 3)
     - 0
     - Stream
     - Stream
   * - 12
     - Tile t (an OUTPUT region of size 0)
     - 0
     - Region
     - t, then region
   * -
     - Writer w
     - Array: 0 SEG, 1 CRD, 2 VAL
     - 0
     - w, then array
   * - 13
     - Merge-accumulator
     - 0
     - SPILL location
     - One item
   * - 14
     - Ring stop
     - Lane
     - 0
     - Lane
   * - 15
     - Scanner u
     - Array: 0 SEG, 1 CRD, 2 VAL
     - 0
     - u, then array
   * - 16
     - Write streams
     - 0
     - Stream
     - Stream
   * - 17
     - Write streams
     - The lowest stream that names the same array
     - Stream
     - Stream
   * - 18
     - Tile t
     - 0
     - Region
     - t, then region
   * - 19
     - Writer w
     - Array: 0 SEG, 1 CRD, 2 VAL
     - 0
     - w, then array
   * - 20
     - Scanner u, then writer w
     - Case: 0 DIM, 1 WRITE_DENSE
     - 0
     - Unit, then case

Tokens
======

A token is a 3-bit control code and a 32-bit data word (35 bits, control in
the upper bits). A crossbar lane carries it with a valid bit (36 bits).

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Code
     - Name
     - Meaning
   * - 0
     - DATA
     - Coordinate, reference or value, by the stream's role
   * - 1
     - EMPTY
     - A missing reference or value (union). Reads as zero in a value stream
   * - 2
     - DONE
     - End of the stream, exactly once and last
   * - 3
     - reserved
     - Stream error SERR_RESERVED
   * - 4 to 7
     - S0 to S3
     - Stop of level 0 to 3

Stops are never merged. Every fiber ends with its own S0, and every
enclosing fiber ends after it with its own stop of its level. Coordinates
within a fiber strictly increase as unsigned numbers, and 0xFFFFFFFF is a
legal coordinate.

A stream without stops is a single element. It holds exactly one DATA or
EMPTY token before its done (``v D``), as a reducer emits for one fiber or a
LOOKUP scanner for one reference. A done alone (``D``) is an empty stream and
is legal at every input. A stream whose done follows two or more DATA or
EMPTY tokens and no stop (``a b D``) is the stream error SERR_STOP. The unit
that takes it reports the error when its done arrives, or earlier where a
partner stream's structure disagrees first. At a DMA gather input the read
streams unit reports it, and the rows of the references before the done may
already have been read. A reducer whose output would be
such a stream (two fibers and no stop above S0, ``a S0 b S0 D``) reports
SERR_STOP in place of its done. A union of two streams without stops whose
coordinates differ (``a D`` and ``b D``) gives such a stream, ``a b D`` with
EMPTY on the side that lacks each coordinate, and the unit that takes it
reports the error. A coordinate writer without ``mask`` takes
a single coordinate (``c D``) as an element with no fiber around it. It
stores crd [c] (and its value in WRITE_CRD_VAL) after the segment entry 0,
adds no second segment entry, and the job ends with STATUS_OK. A writer
with ``mask`` set reports SERR_STOP for the same stream.

A value token carries BF16 and INT16 values in data [15:0] with data [31:16]
zero. FP32 and INT32 values use all 32 bits.

In memory, segment and coordinate entries are 32 bits, two to a 64-bit tile
word with entry 2k in bits [31:0]. Value entries are 16 bits, four to a
word with entry 4k in bits [15:0], or 32 bits when ``val_wide`` is set. The
same packing holds in memory, in little-endian byte order.

Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - AXI4-Lite read and write in the same cycle
     - The order is free. A read of the register being written returns the
       old or the new value
   * - Doorbell (TAIL write) and a HEAD advance in the same cycle
     - Both take effect. The fetcher compares its read index with the new
       TAIL from the next cycle
   * - INT_STATUS write of 1 and a hardware set of the same bit
     - The bit ends set
   * - CQ_HEAD write and a record held by a full completion ring
     - The record write may start from the cycle after the write
   * - Write to a ring's BASE_LO, BASE_HI or SIZE while CONTROL.enable is set
     - Ignored (OKAY response)
   * - A ring's SIZE write and an entry read or a record write begun before
       it, answered before, in or after the write's cycle
     - HEAD and TAIL, or CQ_TAIL, read 0 after the write until entries of
       the new ring are read or records are written into it. The earlier
       entries still load and run, and the earlier record may still set its
       interrupt bits, but neither moves an index of the new ring
   * - URGENT_CLUSTERS written while jobs of both classes run and wait
     - Takes effect from the next cycle for allocation and for the header
       check. Running and loaded jobs, and a job in the middle of its shadow
       load, keep their clusters and their class, also for their DMA
       traffic, and run to their end. A job waiting at
       allocation is rejected with STATUS_DESCRIPTOR if its cluster count is
       above its class's new longest run, and otherwise allocated from the
       clusters its class now owns. A job whose header has not arrived, and
       ring entries read ahead, are checked against the value at their
       header check. A cluster that changed class takes a job of its new
       class into its shadow configuration once the shadow is free, and that
       job starts when the job running there ends. Records are published as
       for any other job
   * - Job end (flush) and the start of a loaded job on the same cluster
     - The flush comes first. The loaded job starts in the next cycle at the
       earliest, and none of the ended job's reads reaches its regions.
       Flush and start act at the clusters three cycles after they are
       decided, in the same order and spacing, so the units see the start
       one cycle after the flush at the earliest
   * - A loaded job's first fill and the flush of the job that ended on
       its clusters
     - The flush acts first. The DMA takes the new job's start one cycle
       after the clusters, in the cycle the tiles take its job number, so
       no fill of the new job meets a tile that has not been flushed
   * - A stream error or sinks done of an ended job still on its way to
       the command processor when the next job starts on its clusters
     - Ignored. The new job's end conditions and stream errors are read
       from S + 6 for a start taken in S, when they show its own
       configuration
   * - Two jobs reach their end in the same cycle
     - They end in consecutive cycles, the urgent job first, then the job
       with the lower base cluster. A rejection from a front end ends after
       the running jobs of its class
   * - Urgent and normal addresses on AR or AW in the same cycle
     - Urgent first
   * - A staged urgent write burst while normal bursts are staged ahead of it
     - The urgent address is issued first. It waits only for an address
       already on AW and for the limit of two bursts with W beats
       outstanding
   * - Write bursts of several streams of one class staged at once
     - The order between streams is free. The bursts of one stream keep
       address order
   * - Write streams of one tile with bursts ready in the same cycle
     - The tile's words are popped one burst after another, in the order
       the bursts were picked. The order between the streams is free
   * - A job end while its write bursts are popped, staged or sent
     - Bursts without an address are dropped and never reach AW. Bursts
       with an address, including one whose address is chosen in the cycle
       the DMA takes the discard (E + 3 for an end in E), are sent whole on
       W. The completion record is written
       after their responses have arrived. The clusters are free from the
       next cycle, as for any end
   * - The DMA's discard of a job (E + 3 for an end in E) in the cycle one
       of its write bursts is picked, or in the cycle the last beat of one
       is staged
     - The picked burst is not taken and the stream stops. The staged burst
       is dropped with the unstaged ones and never reaches AW. Its staging
       buffer is freed once, in the discard cycle, and may be taken by
       another job from the next cycle
   * - Urgent command read and urgent data read
     - Command read first
   * - Ring-entry read and descriptor read of one class
     - Ring-entry read first
   * - A freed read tag, urgent and normal reads waiting
     - Urgent read first
   * - Reorder-buffer drain, several streams with a beat ready
     - Urgent streams first, then round robin over streams whose tile has
       room for the beat. After 15 urgent beats in a row that left while a
       normal beat was ready, one normal beat goes first
   * - Two clients request one tile in the same cycle
     - One access a cycle, round robin over the nine clients. A client that
       stays eligible waits at most eight cycles, so it is granted at least
       once in every nine cycles
   * - A job end while fill words of the job are queued in a tile or on its
       fill port
     - Dropped, and none is written. From the next cycle the tile's fill
       queue is empty and the DMA holds the tile's four fill credits, so a
       job started on the cluster in that cycle fills at the full rate
   * - A job end while pops of the job are queued in a tile, on its drain
       port or answering
     - Dropped. The drain engine ignores its tile's responses for four
       cycles and takes no burst in them. It holds its four drain credits
       from the next cycle
   * - A credit returns to the DMA in the cycle it sends on the same port
     - Both take effect, and the count is unchanged
   * - A credit returns to the DMA in the cycle of a job end on the cluster
     - It is ignored, and the count is set to four
   * - An array count of the ended job still on its way to the DMA when the
       next job starts on the cluster in E + 1 with a write stream on the
       same writer array
     - Never reaches the new stream. The writer's count and final flag are
       zero from E + 4 and the DMA's input register from E + 5. Write
       stream s loads at the end of E + 7 + s, holds its array size and
       final flag at zero until then, and takes its first count in
       E + 8 + s
   * - A pop at the head of a tile's drain queue while its output region is
       empty
     - Does not arise while the placement rules of "Unit registers" hold,
       which the configuration check enforces. The writer counts an element only once its word has
       been appended to the region, and a burst is picked on that count, so
       every pop finds its word. The tile would hold such a pop at the head
       until the region held a word
   * - A reader reaches an input region's fill pointer
     - The reader stalls until the word has been filled
   * - A GATHER scanner reaches a row not yet filled
     - The scanner stalls until the word has been filled
   * - A free from the GATHER scanner and a row reserved by the gather
       front end in the same cycle
     - Both take effect. The reservation is checked against the room before
       either
   * - A GATHER scanner's POP before the fill of the row's last word,
       padding included
     - The POP waits until that word has been filled
   * - A gather reference while its region has no room for the row
     - The reference waits at the DMA gather input until the scanner has
       freed enough rows. References behind it wait too
   * - A gather reference that arrives at the end or abort of its job
     - Dropped with the job's other reads. No row of it reaches the next
       job's regions
   * - A writer finds its output region full
     - The writer stalls until the DMA has drained a word
   * - A merge-accumulator pass reads the spill that the previous pass wrote
     - The reads start only after the last write of that spill has been
       granted, so they return the written words
   * - Completion ring full
     - Record writing of both classes stops. Jobs still end and free their
       clusters until their class's pending buffer is full, and a full
       buffer holds further ends of that class only
   * - Record of each class ready in the same cycle
     - Urgent first
   * - Read error response for a read of a job that has ended
     - Dropped
   * - Several errors of one job in the same cycle
     - The reported one is free
   * - Flush of one job while a job on a neighbouring cluster moves tokens
       on its own lanes
     - The other job's stops and lanes keep every token, and its lanes keep
       moving in the flush cycle
   * - Ring lane and crossbar stage both full
     - The lane holds its tokens, and the lanes of other streams move on
