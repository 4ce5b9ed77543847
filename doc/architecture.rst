===========================
Finback-SpTA architecture
===========================

Finback-SpTA runs sparse tensor expressions as graphs of fibertree stream
primitives, following the streaming model of *Onyx: a programmable
accelerator for dense and sparse applications* (section III and Fig. 2) and
the dataflows of *FEASTA: A Flexible and Efficient Accelerator for Sparse
Tensor Algebra in Machine Learning*. A command processor reads jobs from
rings in memory and loads each into the shadow configuration of one or more
clusters. A fiber DMA moves tensors between memory and the level-buffer tiles
of the clusters. Inside a cluster, scanners turn stored levels into
coordinate, reference and value streams, the other primitives combine them,
and writers store the result levels, which the DMA writes back. The ports,
registers and memory layouts are specified in *Finback-SpTA interface*.

Block
=====

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Unit
     - Count
     - Role
   * - Command processor
     - 1
     - Registers, submission and completion rings, interrupt, descriptor
       fetch and shadow load, cluster allocation, watchdog
   * - Fiber DMA
     - 1
     - AXI4 master, 64-tag read engine with reorder buffer, write engine, two
       classes
   * - Cluster
     - 4
     - Primitives, crossbar, four level-buffer tiles, ring stop, shadow and
       active configuration
   * - Level-buffer tile
     - 4 per cluster
     - 4096 x 64 single-port SRAM, eight regions, round-robin port arbiter
   * - Scanner
     - 4 per cluster
     - Reads a level and emits coordinate and reference or value streams
   * - Writer
     - 2 per cluster
     - Builds the segment, coordinate and value arrays of a result level
   * - Intersect/union
     - 2 per cluster
     - Joins two coordinate-reference stream pairs
   * - Repeater
     - 2 per cluster
     - Repeats a reference over the fiber of a second stream
   * - Dropper
     - 1 per cluster
     - Removes outer coordinates whose inner fiber is empty
   * - Value unit
     - 2 per cluster
     - Multiply, add, max and min of two value streams
   * - Reducer
     - 2 per cluster
     - Reduces each fiber of a value stream to one value
   * - Merge-accumulator
     - 1 per cluster
     - Merges partial-sum fibers, or accumulates dense rows
   * - Crossbar
     - 1 per cluster
     - 32 sources to 40 destinations, one registered hop
   * - Ring stop
     - 1 per cluster
     - Four lanes in each direction between neighbouring clusters

The block runs on one clock at 533 MHz in the reference flow, and all unit
outputs are registered.

Unit boundaries
---------------

The command processor, the fiber DMA, the four clusters and the ring links
are placed apart, so a signal between two of them is given a cycle of its
own. It leaves a register in the sending unit and meets a register in the
receiving unit. Between the two registers there is at most shallow logic (a
gate, a two-way select, the decode of a few register bits), and never an
arbiter, an adder, a priority pick or a wide compare. A valid/ready pair
meets the rule when valid and data leave registers, ready leaves a register,
and each side takes the transfer with a plain AND of valid and ready into
its registers. The rule holds for every port between these units.

The ASAP7 registers with a reset, and those of the smaller sizes without
one, have an inverting output only. Where both ends of a port are
synthesized together, the inverter is folded into the receiving logic. A
cluster is synthesized apart from the rest and its pins keep their polarity,
so a register that drives a cluster pin would reach it through an inverter,
which costs the share of the cycle that the pin leaves. The registers of
the DMA's fill and drain ports and gather ready, and of the gather front
end's request, therefore hold the complement of the port, and their
inverting outputs drive the pins. They reset to all ones, so every field of
these ports, valid and ready included, reads zero in reset and after it.

The command processor drives flush, start, job number and the configuration
port from its own registers. Each cluster takes them into an input register
and copies flush and start into one register for each unit, so every unit
of the cluster sees them in the same cycle. Synthesis would join these equal
registers into one, so each copy carries a keep attribute. The netlist of
``make synth-unit UNIT=fb_cluster`` holds 26 flush and 3 start copies. The
ring links take the flush
through two registers of their own, and the DMA takes the discard through
two registers and the job start through three. For an event held in the
command processor's output register in cycle C, the receivers act in these
cycles:

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - Signal
     - Receiver
     - Cycle
   * - Flush
     - Every unit of the cluster (configuration, crossbar, ring stop,
       tiles, gather front ends, primitives, error register), and the ring
       links that arrive at or leave the cluster
     - C + 2
   * - Start, configuration write, shadow clear, link bit
     - Configuration of the cluster, and the gather front ends for the start
     - C + 2
   * - Job number
     - Tiles of the cluster, through a further copy in each tile
     - C + 3
   * - Discard
     - Fiber DMA
     - C + 2
   * - Job start
     - Fiber DMA
     - C + 3
   * - Stream tables of the started job, entry s
     - Fiber DMA, through each cluster's table register and the DMA's
       input register (see `Stream tables`_)
     - C + 5 + s

The command processor offers the ring-entry reads and the descriptor
bursts of each class on two read request ports of their own, each driven
from a register. The DMA takes each port into a register slice of two
entries, whose ready is a register and which passes one request a cycle.
A request therefore reaches the DMA's command address registers from the
slice, inside the DMA, and the slice adds one cycle to every command read
and to the urgent budget below. The command writes are valid/ready pairs
that meet the rule as they stand. The read beats and write responses leave
registers, and the command processor registers the read beats once more
before it checks a ring entry's length, which adds one cycle to every
command read and none to the urgent budget.

Flush, start and configuration writes keep their order and spacing on the
way, so every unit sees them as the command processor issued them, and the
DMA discards a job in the same cycle as its clusters are flushed. The DMA
takes the start one cycle after the clusters, and each cluster then sends
the stream tables of its new active configuration to the DMA, one entry a
cycle. The tables do not cross the boundary at any other time.

Status flows back the same way. The table gives, for a change in cycle t of
the condition named, the cycle in which the receiver acts on it.

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - Signal
     - Registers on the way
     - Cycle
   * - Sinks done
     - Cluster output register, command processor input register
     - t + 2
   * - Shadow finding
     - Cluster output register, command processor input register
     - t + 2
   * - Stream error, crossbar activity
     - Cluster error or activity register, command processor input register
     - t + 2
   * - Array counts
     - Writer count register, command processor or DMA input register
     - t + 1 after the writer's register
   * - Job idle, writes done, job activity, DMA error
     - DMA status register, command processor input register
     - t + 2
   * - Lane modes and link bit of a neighbour
     - Neighbour's shadow register, cluster input register
     - t + 1 after the neighbour's register

The round trips that follow from the two tables are given once here and used
by the command processor:

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Round trip
     - Cycles
   * - Last configuration write or clear issued in C, check sampled
     - The shadow takes it in C + 2, the finding is final in C + 44 and
       reaches the command processor in C + 46. The check stage samples in
       C + 47
   * - Start issued in C, end conditions and cluster errors first used
     - The active copy changes at the end of C + 2, and sinks done of the
       new configuration reaches the command processor in C + 5, the fifth
       cycle after the start. The DMA counts the job busy from the cycle
       its boundary register takes the start, so the job's writes done is
       low there from C + 3
   * - Start issued in C, writes done of a job without write streams
     - The last table entry loads at the end of C + 20, the DMA's writes
       done rises in C + 22 and reaches the command processor in C + 23,
       the earliest end of a job that ends without an error
   * - Crossbar or AXI activity in t, seen by the watchdog
     - t + 2

Streams
=======

A stream carries the tokens of one level role (coordinates, references or
values) from one output to one or more inputs. Stops are never merged, unlike
the merged form of the Onyx streams: every fiber ends with its own S0, and
every enclosing fiber ends after it with its own stop of its level. A
consumer can therefore count fibers. An outer fiber with no inner fibers is a
bare S1, and one whose only inner fiber is empty is ``S0 S1``. Back-to-back
stops are common and legal. A done comes exactly once, as the last token.
A stream without stops holds one element (``v D``), which is how a reduced
fiber or a looked-up reference travels alone. The units count the elements
taken before the first stop of each input stream, to two, and report a second
one as SERR_STOP when the done arrives. An intersect unit's reference input
and the value input of a WRITE_CRD_VAL writer are counted through the
coordinates, whose structure they must share, and a reducer counts its results
(*Finback-SpTA interface*, "Tokens").

The matrix below is used in the examples. Its row level is compressed with
segment array ``[0, 3]`` and coordinates ``[0, 1, 3]``, so row 2 is not
stored. Its column level has segment array ``[0, 2, 2, 3]`` and coordinates
``[1, 3, 0]``, with values ``[a, b, c]``. Row 1 is stored but empty.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Stream
     - Tokens
   * - Row coordinates
     - ``0 1 3 S0 D``
   * - Row references
     - ``0 1 2 S0 D``
   * - Column coordinates
     - ``1 3 S0 S0 0 S0 S1 D``
   * - Column references
     - ``0 1 S0 S0 2 S0 S1 D``
   * - Values
     - ``a b S0 S0 c S0 S1 D``

Three invariants hold on all streams and carry assertions at the unit outputs:
the coordinates of a fiber strictly increase, stops and done nest correctly
with one done per stream, and no token is lost or duplicated across the
crossbar.

A scanner passes coordinates from memory as they are stored, so the order
invariant holds at a scanner output only for well-formed tensors, and the
assertions there leave it out. The dropper keeps the order of its inputs
without checking it, so the assertions at its outputs leave order out too.
A coordinate array that is out of order in memory is reported as SERR_ORDER
by the first unit downstream that checks order (an intersect unit, a writer
or the merge-accumulator).

Primitives
==========

All primitives follow the same rules. An input FIFO of four entries, whose
ready is a flop, sits on each input, unless the unit states a deeper one. Outputs are registers, held until
taken. An output whose
enable bit is clear is a sink that takes and drops all tokens. A primitive
does nothing while its enable bit is clear, stops consuming after it reports
a stream error, and returns to its reset state in the cycle of a flush.
After a done has passed it takes nothing more until the next flush.

The latencies below run from the cycle a token is valid at an empty input
FIFO, with the output ready, to the cycle its result is valid at the output.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Primitive
     - Latency
     - Rate
   * - Intersect/union
     - 2
     - One decision a cycle, taking a token from one or both sides
   * - Repeater
     - 2
     - One output token a cycle
   * - Dropper
     - 2
     - One inner token a cycle
   * - Value unit
     - 6
     - One operand pair a cycle
   * - Reducer
     - 11 from the closing S0
     - One input token a cycle, for any mix of fiber lengths
   * - Merge-accumulator
     - See `Rate and latency`_
     - Sorted mode takes one input pair a cycle while a bank has room.
       Dense mode takes one input pair a cycle while the previous row
       leaves, so a group of E input pairs takes about max(E, ``columns`` +
       1) cycles. Both emit one output pair a cycle

Scanner
-------

A scanner reads one level of a stored tensor. Its input is a reference
stream and its outputs are coordinates (output 0) and references or values
(output 1).

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Mode
     - Output for an input reference r
   * - COMPRESSED
     - For each position p from seg[r] to seg[r + 1] - 1, coordinate crd[p]
       and reference p, then S0
   * - CMP_VALUE
     - As COMPRESSED, with val[p] on output 1
   * - DENSE
     - For each i from 0 to DIM - 1, coordinate i and reference r x DIM + i
       (low 32 bits), then S0
   * - DENSE_VAL
     - As DENSE, with val[r x DIM + i] on output 1
   * - LOOKUP
     - val[r] on output 1. Output 0 is not used
   * - GATHER
     - For each i from 0 to DIM - 1, coordinate i and value i of the next
       row of its GATHER region (the VAL array), then S0. The row is then
       freed
   * - BITVECTOR
     - For each of the first seg[r + 1] - seg[r] set bits of fiber r's mask,
       lowest first, its coordinate and its position, then S0 (see
       `Bitvector levels`_)
   * - BV_VALUE
     - As BITVECTOR, with the value at the position on output 1

All modes treat the other input tokens alike. An input EMPTY gives an
empty fiber (a bare S0), except in LOOKUP mode, where it gives a DATA token of
value 0. An input stop Sk gives S(k + 1), or passes unchanged in LOOKUP mode.
An input S3 is a stream error (SERR_STOP), except in LOOKUP mode. DONE
passes.

In GATHER mode the value of a DATA reference is not used: the DMA has
already read the row that the reference names into the region, in the same
order (see `Gather streams`_). An EMPTY reference gives a bare S0 and takes
no row, as the gather stream reads none for it. The scanner reads the row's
words in order from the row's first line, stalling on a word not yet
filled, and frees the whole row (DIM values rounded up to whole lines)
after it has read its last word. Its reads wrap from the region's last line
to its first, so a read never passes the end of a GATHER region. Freeing a
row also drops the scanner's line and its memory of the last word read,
because the next row can land in the same words. A GATHER scanner has no
root mode.

A root scanner reads the fiber at reference 0. With root ONCE it has no
input and emits that fiber once as soon as the job starts, followed by done
(``0 1 3 S0 D`` for the row level above). With root PER_TOKEN it scans the
fiber once for each DATA or EMPTY input token, whatever its value, and
treats stops and done as above. A root level's segment array is ``[0, n]``.
A root scanner in LOOKUP mode reads val[0] instead (``val[0] D`` with root
ONCE).

In LOOKUP mode output 0 carries nothing, not even stops or done, so its
enable bit must be clear. A DENSE level with DIM 0 gives empty fibers, and a
compressed fiber whose segment pair does not increase (seg[r + 1] <= seg[r])
is an empty fiber, not an error.

Examples with the column level above:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Input
     - Output 0
     - Output 1
   * - ``0 1 2 S0 D``
     - ``1 3 S0 S0 0 S0 S1 D``
     - ``0 1 S0 S0 2 S0 S1 D``
   * - ``0 E 2 S0 D``
     - ``1 3 S0 S0 0 S0 S1 D``
     - ``0 1 S0 S0 2 S0 S1 D``
   * - ``S0 S0 S1 D``
     - ``S1 S1 S2 D``
     - ``S1 S1 S2 D``
   * - ``2 S0 D`` (CMP_VALUE)
     - ``0 S0 S1 D``
     - ``c S0 S1 D``
   * - ``2 E S0 0 S1 D`` (LOOKUP)
     - unused
     - ``c 0 S0 a S1 D``
   * - ``0 1 S0 D`` (DENSE, DIM 3)
     - ``0 1 2 S0 0 1 2 S0 S1 D``
     - ``0 1 2 S0 3 4 5 S0 S1 D``

A root level with coordinates ``[0, 7, 0xFFFFFFFF]`` gives
``0 7 0xFFFFFFFF S0 D``. The largest coordinate is an ordinary value
throughout the block, and no unit uses it as a marker.

A read at or past the end of its region, or an index past the end of the
tile (a reference or dense index too large for any tile), is a stream error
(SERR_REGION). A fiber that ends exactly at a region's last entry is read in
full, and one that runs past it is reported. Because reads run ahead of the
outputs, the error can be reported before the tokens of earlier fibers have
all left. The segment pair of the next reference is
fetched while the current fiber streams. Each array the scanner walks has a
line of four words, hits are served without a port access, and reads are
issued ahead of the consumer up to the line's room. Line reads never pass the
end of the region. The ref times DIM product of the dense modes is computed
in two pipeline stages.

Writer
------

A writer stores one result level into output regions and counts its
elements. Input 0 is a coordinate stream and input 1 a value stream.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Mode
     - Behavior
   * - WRITE_CRD
     - The segment array starts with 0 and gets the running coordinate count
       after every S0. The coordinate array gets all coordinates. A stop
       above S0 closes a fiber of an outer level and writes no entry
   * - WRITE_CRD_VAL
     - As WRITE_CRD, and one value per coordinate from input 1, whose
       structure must match input 0 token for token (else SERR_STOP)
   * - WRITE_DENSE
     - Values only, from input 1. Stops write nothing. Input 0 is not used

With ``mask`` set, WRITE_CRD and WRITE_CRD_VAL store the coordinate array
as a bitvector mask (see `Bitvector levels`_).

Done ends the level. The writer then writes the last, partly filled word,
marks its counts final and reports done. An EMPTY value token is written as
0. A coordinate that does not exceed its predecessor in the fiber is a
stream error (SERR_ORDER), and an element past the array's capacity is
SERR_OVERFLOW. Entries are packed into 64-bit words, and each word is
written once, when it is full or at done, because the SRAM has no byte mask.
A writer stalls while its output region is full. Input 0 of writer 1 has a
FIFO of 16 entries, and the other writer inputs the primitives' four (see
`Gather streams`_).

Each array has its own FIFO of two words, and a full word passes it and
then the writer's port register on its way to the tile. The port takes the
lowest array with a word first (segment, coordinate, value) and holds its
append until the tile grants it. The writer keeps two counts of each array.
The element count, which gives the segment entries and the capacity check,
counts an element when the writer takes it. The capacity check reads a
register, which is loaded with the compare of the capacity and the count of
the next cycle. From a flush until the first element it reads the capacity
alone, so a capacity loaded at a job's start applies from the job's first
cycle. The capacity must not change between the first element and the next
flush. A mask word adds two entries, so a mask array is checked with the
halves of the count and the capacity, and an odd capacity leaves its last
entry unused. The count that the writer
reports to the DMA and the command processor counts an element only once the
word that holds it has been appended to the region, so it includes the last,
partly filled word only after that word's grant. Its register takes each
grant in the cycle after it. The reported count of an array is therefore
never ahead of the array's words in the tile, and it equals the element
count when the writer reports done.

The final flag is a bit of the reported count and is set in the same
register as done. After the done token the writer pushes each array's
partly filled word into its FIFO, and it raises done once every FIFO is
empty, no partly filled word is left and its port holds no append. The last
grant g is therefore in the count register in g + 1, and done and the final
flag follow in g + 2 at the earliest, so the flag never reaches the DMA
ahead of the count it closes. A flush clears the count and the flag in the
next cycle.

Examples (values v):

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Input 0
     - Arrays and counts
   * - ``1 3 S0 S0 0 S0 S1 D``
     - seg ``[0, 2, 2, 3]`` (4), crd ``[1, 3, 0]`` (3)
   * - ``S0 D``
     - seg ``[0, 0]`` (2), crd empty (0)
   * - ``D``
     - seg ``[0]`` (1), crd empty (0)
   * - ``S0 S0 S1 S1 S2 D``
     - seg ``[0, 0, 0]`` (3), crd empty (0)

Intersect and union
-------------------

The unit takes two coordinate and reference stream pairs (crd0 with ref0,
crd1 with ref1) and emits a coordinate and both references. References are
opaque, so values can ride in them. Intersection emits the coordinates found
on both sides. Union emits all coordinates and puts EMPTY on the reference
output of the side that lacks it. Stops must agree in level. The side that
reaches a stop first waits for the other, which drains its remaining
coordinates, and the stop is emitted once on all three outputs. A level
mismatch, or a stop against a done, is SERR_STOP. A coordinate that does not
exceed its predecessor on its side is SERR_ORDER. A reference input whose
output is disabled is not read, and its tokens are dropped on arrival.

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Side 0 (crd, ref)
     - Side 1 (crd, ref)
     - Output (crd / ref0 / ref1)
   * - ``0 2 5 S0 D``, ``r0 r1 r2 S0 D``
     - ``2 3 5 S0 D``, ``q0 q1 q2 S0 D``
     - Intersection: ``2 5 S0 D`` / ``r1 r2 S0 D`` / ``q0 q2 S0 D``.
       Union: ``0 2 3 5 S0 D`` / ``r0 r1 E r2 S0 D`` / ``E q0 q1 q2 S0 D``
   * - ``1 S0 4 S0 S1 D``, ``r0 S0 r1 S0 S1 D``
     - ``S0 S0 S1 D``, ``S0 S0 S1 D``
     - Union: ``1 S0 4 S0 S1 D`` / ``r0 S0 r1 S0 S1 D`` /
       ``E S0 E S0 S1 D``. Intersection: ``S0 S0 S1 D`` on all three
   * - ``S1 D``
     - ``S1 D``
     - ``S1 D`` on all three
   * - ``5 0xFFFFFFFF S0 D``, ``r0 r1 S0 D``
     - ``0xFFFFFFFF S0 D``, ``q0 S0 D``
     - Intersection: ``0xFFFFFFFF S0 D`` / ``r1 S0 D`` / ``q0 S0 D``
   * - ``7 S0 D``
     - ``S1 D``
     - SERR_STOP (after 7 has been drained)

The second row is a union in which one input is empty for a whole level.
The empty fibers are kept, so the output has as many fibers as its inputs.

The unit decides on the heads of both inputs in one cycle. It consumes one
token a cycle from one or both sides without bubbles while its inputs are
valid and its outputs ready. Because the input FIFO's ready is a flop, the
ports take nothing for one cycle right after output backpressure has filled
both input FIFOs, while the unit itself still takes a token in that cycle.

Repeater
--------

For each DATA (or EMPTY) token of the reference input, the repeater takes one
fiber of the repeat signal and emits the reference once for each DATA or EMPTY
token of that fiber, then the fiber's S0. An EMPTY reference is repeated as
EMPTY. A reference stop S3 has no partner and is SERR_STOP. A stop Sk of the
reference stream pairs with the signal's S(k + 1), which is emitted. Done
pairs with done.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Reference
     - Signal
     - Output
   * - ``p0 p1 S0 D``
     - ``0 2 S0 1 S0 S1 D``
     - ``p0 p0 S0 p1 S0 S1 D``
   * - ``p0 p1 S0 D``
     - ``S0 3 S0 S1 D``
     - ``S0 p1 S0 S1 D``
   * - ``S0 p2 S0 S1 D``
     - ``S1 5 S0 S1 S2 D``
     - ``S1 p2 S0 S1 S2 D``

The reference input of repeater 0 has a FIFO of 16 entries, and the other
inputs of both repeaters have the primitives' four. A reference stays in
the FIFO until its signal fiber has passed, so the deeper FIFO lets the unit
that feeds it run up to 16 fibers ahead (see `Gather streams`_).

Dropper
-------

For each outer DATA coordinate the dropper looks at the first token of the
matching inner fiber. If the fiber is empty (a bare S0), the coordinate and
that S0 are both dropped. Otherwise the coordinate is emitted and the inner
fiber passes, the coordinate leaving together with the fiber's first
token. An outer stop Sk pairs with the inner S(k + 1), and both pass. Done
pairs with done.

.. list-table::
   :header-rows: 1
   :widths: 24 26 24 26

   * - Outer in
     - Inner in
     - Outer out
     - Inner out
   * - ``1 2 4 S0 D``
     - ``7 S0 S0 3 8 S0 S1 D``
     - ``1 4 S0 D``
     - ``7 S0 3 8 S0 S1 D``
   * - ``1 2 S0 D``
     - ``S0 S0 S1 D``
     - ``S0 D``
     - ``S1 D``
   * - ``1 S0 2 S0 S1 D``
     - ``S0 S1 5 S0 S1 S2 D``
     - ``S0 2 S0 S1 D``
     - ``S1 5 S0 S1 S2 D``

Value unit
----------

The value unit takes two value streams of identical structure. For each pair
of DATA or EMPTY tokens it emits one DATA token, op(a, b), with EMPTY read as
zero. Stops and done pass once. A mismatch in structure is SERR_STOP. The
result is FP32 for BF16 and FP32 operands and INT32 for INT16 and INT32
operands. A float operand type with an integer one is SERR_TYPE, reported as
soon as the unit is enabled. Bits [31:16] of a BF16 or INT16 operand are
ignored, and two EMPTY operands give op(0, 0).

With a = ``x1 x2 S0 E S0 S1 D`` and b = ``y1 y2 S0 y3 S0 S1 D`` the output of
MUL is ``x1*y1 x2*y2 S0 0*y3 S0 S1 D``.

The pipeline has an issue register, three ALU stages and an output buffer
that holds all tokens in flight, and it delivers one result a cycle. Every
operation takes the three stages that the FP32 multiplier needs, so results
leave in issue order.

Input b of each value unit has a FIFO of 16 entries, and input a the
primitives' four. In the row-wise mappings input b takes a scanner's values
while input a waits for the references of the same fiber, which pass the
repeater first (see `Deadlock freedom`_). In gathered SDDMM input b of value
unit 1 holds the mask values of the rows in flight (see `Gather streams`_).

Reducer
-------

The reducer turns each S0-terminated fiber into one value. An input stop Sk
with k of 1 or more is emitted as S(k - 1), and done passes. An empty fiber
gives a +0 DATA token when ``empty_zero`` is set and nothing otherwise, so
the value stream can stay aligned with the dropper's output. Inputs are FP32
or INT32 values (BF16 and INT16 values pass through a value unit first), and
an EMPTY token is an element of value 0.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Input
     - Output (``empty_zero`` set / clear)
   * - ``v0 v1 v2 v3 v4 S0 S0 w0 S0 S1 D``
     - ``r +0 w0 S0 D`` / ``r w0 S0 D``
   * - ``a S0 S1 S1 S2 D``
     - ``a S0 S0 S1 D`` / ``a S0 S0 S1 D``

Here r is ((v0 + v4) + v1) + (v2 + v3), as the next section defines. The
reducer accepts one token a cycle. Element i of a fiber goes to accumulator
i mod 4 behind the two-stage adder, so an accumulator's previous add has
always landed when its next element arrives.

Merge-accumulator
-----------------

The merge-accumulator sums groups of partial-sum fibers. Input 0 is a
coordinate stream, with an input FIFO of 16 entries (see `Deadlock
freedom`_), and input 1 a value stream, and the outputs are a
coordinate stream (output 0) and a value stream (output 1). Each input fiber
ends with S0, and a group of fibers ends with S1. The unit emits one fiber
per group, ended by S0, so an input stop Sk with k of 1 or more leaves as
S(k - 1). Done passes. In sorted mode the group's fibers are merged, and the
values of equal coordinates are added. In dense mode the group's elements are
accumulated into a row of ``columns`` values, which leaves as a dense fiber.
Values are FP32, added with the block's FP32 adder, or INT32 with a wrapping
add, as ``int`` selects (see `Arithmetic`_).

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Port
     - Crossbar number
     - Role
   * - Coordinate input
     - destination 28
     - Fibers of coordinates, groups ended by S1
   * - Value input
     - destination 29
     - The values of those coordinates, token for token
   * - Coordinate output
     - source 22
     - Result coordinates, enabled by ``crd_en``
   * - Value output
     - source 23
     - Result values, enabled by ``val_en``
   * - Tile client
     - client 6 of each tile
     - Reads and writes of the SPILL region, sorted mode only

Input 0 has a FIFO of 16 entries and input 1 the primitives' four, and
each output is a register held until taken. The unit presents a token pair on both enabled
outputs and moves on once each has been taken, so the two outputs behave as
a fork.

Pairing
~~~~~~~

The two inputs are taken together, one token from each in the same cycle.
Their tokens must agree in kind. The checks below are made in the order
given, and the first that fails is the stream error reported.

.. list-table::
   :header-rows: 1
   :widths: 28 28 44

   * - Coordinate token
     - Value token
     - Meaning
   * - control code 3 or EMPTY
     - any
     - SERR_RESERVED
   * - any
     - control code 3
     - SERR_RESERVED
   * - DATA c
     - DATA v or EMPTY
     - An element (c, v). EMPTY is the value 0 (+0 in FP32)
   * - Sk
     - Sk
     - Stop of level k
   * - DONE
     - DONE
     - End of the streams
   * - any other pair
     -
     - SERR_PAIR

A fiber is open from its first element to its S0, and a group is open from
its first element or S0 to its S1. The rules below hold in both modes.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Input
     - Rule
   * - Element
     - Its coordinate must exceed the previous one of the same fiber, else
       SERR_ORDER. Coordinates are unsigned, and 0xFFFFFFFF is an ordinary
       coordinate
   * - S0
     - Closes the fiber. An empty fiber (a bare S0) adds nothing
   * - S1
     - SERR_STOP while a fiber is open. Otherwise closes the group, whose
       result fiber leaves followed by S0. A bare S1 is an empty group
   * - S2, S3
     - SERR_STOP while a group is open. Otherwise leaves as S1, S2
   * - DONE
     - SERR_STOP while a group is open. Otherwise leaves on both outputs, and
       the unit takes nothing more until a flush

Both outputs carry the same structure, token for token. Output 0 carries
the coordinates and output 1 the values. An output whose enable bit
(``crd_en``, ``val_en``) is clear produces nothing.

Sorted mode
~~~~~~~~~~~

The result of a group holds every coordinate found in any of its fibers,
once, in increasing order, with the sum of that coordinate's values. Fibers
are collected into passes of up to eight leaves, which an eight-leaf merge
tree combines.

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - Coordinates in
     - Values in
     - Output (coordinates / values)
   * - ``1 4 S0 2 4 S0 S1 D``
     - ``a b S0 c d S0 S1 D``
     - ``1 2 4 S0 D`` / ``a c (b + d) S0 D``
   * - ``S1 3 S0 S1 S2 D``
     - ``S1 e S0 S1 S2 D``
     - ``S0 3 S0 S1 D`` / ``S0 e S0 S1 D``
   * - ``S0 S0 S1 S1 S2 S2 D``
     - ``S0 S0 S1 S1 S2 S2 D``
     - ``S0 S0 S1 S1 D`` on both
   * - ``0xFFFFFFFF S0 0 0xFFFFFFFF S0 S1 D``
     - ``a S0 b c S0 S1 D``
     - ``0 0xFFFFFFFF S0 D`` / ``b (a + c) S0 D``
   * - ``5 S0 S0 5 S0 S1 D``
     - ``a S0 S0 E S0 S1 D``
     - ``5 S0 D`` / ``(a + 0) S0 D``
   * - ``D``
     - ``D``
     - ``D`` on both
   * - ``3 3 S0 S1 D``
     - ``a b S0 S1 D``
     - SERR_ORDER at the second 3
   * - ``3 S0 S2 D``
     - ``a S0 S2 D``
     - SERR_STOP at S2
   * - ``3 S0 S1 D``
     - ``a S1 S1 D``
     - SERR_PAIR at the second token

Each of the two local banks holds 512 elements of 64 bits and is a 1R1W RAM
(one read and one write a cycle). One bank takes
the fibers of a pass while the tree merges the pass in the other. The
elements of a pass are stored in arrival order, and each non-empty fiber is
a leaf of the pass. An empty fiber takes no leaf. A pass holds at most
eight leaves and at most 512 stored elements. An element that arrives when
the bank already holds 512 elements, or that opens a new fiber while the
pass has eight leaves, closes the pass as a spill pass, and the element goes
into the next pass. A fiber cut this way continues as a new leaf of the next
pass. The S1 of the group closes the last pass, whose result leaves on the
outputs. A group without elements leaves as a bare S0 and uses no pass.

A spill pass writes its merged fiber into the SPILL region named by the
SPILL register, through the unit's own tile client, one element a word, the
coordinate in bits [31:0] and the value in bits [63:32]. That fiber is leaf
0 of the next pass of the group, whose own fibers take leaves 1 to 7. Leaf
numbers therefore follow arrival order, the spilled fiber first:

* the first pass of a group takes its first eight non-empty fibers (or
  fewer, or a cut fiber last) as leaves 0 to 7;
* every later pass takes the previous pass's spill as leaf 0 and up to seven
  more fibers as leaves 1 to 7.

A group of nine fibers, each of at most 64 elements, merges fibers 0 to 7
in its first pass and the spill with fiber 8 in its second. A group of 64
such fibers takes nine passes (8 + 8 x 7 fibers), and one of 300 takes 43.

The first spill of a group starts at the region's first word, and each
later spill of the group starts at the word after the end of the previous
one, wrapping from the region's last word to its first. A spill that ends
exactly at the region's last word is legal, and the next one starts at the
first word. The region holds C = 4 x size words. The spill of a pass may
hold at most C - n elements, where n is the length of the previous spill of
the same group (0 for the first), because that spill is read while the new
one is written. The element that would pass this limit is a stream error
(SERR_OVERFLOW), and nothing is written past it. The overflow is found as
the spill is written, when the unit may already have taken tokens of later
passes, so if one of those is a stream error too, which of the two the job
reports is free. The tile arbiter serves
the spill reads and writes like any other client, so a spilling group runs
below the unit's full rate.

Values of equal coordinates are added in a fixed tree order that depends
only on the leaf numbers, never on arrival timing or backpressure. Node
(0, 1) adds leaves 0 and 1, nodes (2, 3), (4, 5) and (6, 7) likewise, the
next level adds (0, 1) to (2, 3) and (4, 5) to (6, 7), and the root adds
those two sums, the lower-numbered side always as the first operand. A node
whose coordinate comes from one side only passes that side's value
unchanged, so leaves without the coordinate add nothing, not even +0, and a
coordinate found in one leaf keeps its value bit for bit (-0 included). For
example, a coordinate held by leaves 1, 2 and 6 gets (l1 + l2) + l6, and one
held by leaves 0 to 7 gets ((l0 + l1) + (l2 + l3)) + ((l4 + l5) + (l6 +
l7)). With a group of nine fibers that all hold coordinate c with values
v0 to v8, the result is s + v8, where s is the eight-leaf sum of v0 to v7.

Dense mode
~~~~~~~~~~

Each element (c, v) of a group updates column c of a row of ``columns``
values, from 1 to 1024. The first contribution to a column is stored as it
is, and later ones are added in arrival order. After the group's S1 the row
leaves as ``columns`` DATA tokens and S0, the value of column i on output 1
and coordinate i on output 0, for i from 0 to ``columns`` - 1. A column
without a contribution gives 0 (+0 in FP32), so an empty group gives a row
of zeros. A coordinate at or above ``columns`` is a stream error
(SERR_REGION), checked after its order. The SPILL register is not used.

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - Coordinates in
     - Values in
     - Output with ``columns`` = 4 (coordinates / values)
   * - ``0 2 S0 2 3 S0 S1 D``
     - ``a b S0 c d S0 S1 D``
     - ``0 1 2 3 S0 D`` / ``a 0 (b + c) d S0 D``
   * - ``S1 1 S0 S1 S2 D``
     - ``S1 e S0 S1 S2 D``
     - ``0 1 2 3 S0 0 1 2 3 S0 S1 D`` / ``0 0 0 0 S0 0 e 0 0 S0 S1 D``
   * - ``4 S0 S1 D``
     - ``a S0 S1 D``
     - SERR_REGION at 4

Groups take the two banks in turn, and each row lives in one bank, two
columns a word: column c is held in word c[9:1], in bits [31:0] for an even
c and in bits [63:32] for an odd c. A group accumulates in one bank while
the row of the group before leaves from the other. The first token of a
group (an element, an S0 or its S1) is taken only once the bank's previous
row has left completely, so an update of the next group never meets a word
or a flag of the row that is leaving. The update pipeline uses the read and
write ports of its own bank and the leaving row uses the read port of the
other bank, so neither waits for the other.

An update taken in cycle t reads its word in cycle t + 1, has the word in
t + 2, enters the two-stage adder in t + 3 and writes the whole word back in
t + 5. A bank returns the old word to a read in the cycle of a write to the
same word. The update of the earlier of two updates of one word, taken d
cycles apart, is therefore seen by the later one as follows.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - d
     - Same column
     - Other column of the word
   * - 1
     - Cannot occur
     - The later update takes the earlier result into the other half of
       its word in t + 4, from the write stage
   * - 2
     - The adder takes the earlier result from the write stage in t + 3
     - The other half is taken from the write stage in t + 3
   * - 3
     - The word is taken from the write stage in t + 2
     - As for the same column
   * - 4
     - The word is taken from a register of the last word written, in
       t + 2
     - As for the same column
   * - 5 or more
     - The bank returns the written word
     - As for the same column

Two updates of the same column are always at least two cycles apart,
because the order check keeps them in separate fibers and the fiber's S0
lies between them. Two updates of one word are one cycle apart when a
fiber holds columns 2w and 2w + 1. Every update writes both halves of its
word, each with the latest value, so the bank always holds every earlier
update once its write is done. Because each bank reads and writes in the
same cycle, updates run at one a cycle for any set of columns.

A flag per column of each bank (2,048 in all) records whether the column
holds a contribution of the bank's current group. The first update of a
column sets its flag, and the flag is cleared as the column leaves in the
row, so the bank's next group starts with no contribution. A column whose
flag is clear leaves as 0 whatever its word holds.

The row starts to leave at the earliest in the cycle after its S1 is
taken, while the group's last updates may still be in flight. A word is read for the row
only when no update of the same bank and word is in the pipeline, from
the take to the write stage, so a read waits at most four cycles, and only
at the start of a row. The row reads one word for each column and leaves
at one value a cycle, followed by its S0. A stop above S1 and DONE are
taken only after both banks' rows have left, and leave after them.

Rate and latency
~~~~~~~~~~~~~~~~

The unit takes one token pair a cycle while its banks have room. In sorted
mode the tree emits one output coordinate a cycle whenever the leaves that
hold the next coordinates have data and the output is ready. Its bank gives
one element a cycle to the leaves, so a pass of n stored elements takes at
least n cycles, and a pass with a spill leaf shares the tile port between
its spill reads and writes. The first coordinate of a group that fits one
pass is valid at the output at most 24 cycles after the group's S1 is taken,
when the tree is idle and the output ready.

In dense mode the unit takes one input pair a cycle and, at the same time,
emits the previous row at one value a cycle. A row of ``columns`` values and
its S0 take ``columns`` + 1 output cycles. The row's first value is valid at
most 12 cycles after its S1 is taken, when the other bank's row has left and
the output is ready. With the output ready, back-to-back groups of E input
pairs (elements and stops) take max(E, ``columns`` + 1) cycles each, because
a bank is held from its group's first token to its row's S0, which is about
E + ``columns`` + 2 cycles, and the two banks alternate. A group holding one
fiber of ``columns`` elements (E = ``columns`` + 2) therefore runs at one
pair a cycle, and empty groups (E = 1) at one row every ``columns`` + 1
cycles.

A flush returns the unit to its reset state in one cycle: FIFOs, passes,
the spill being written or read, the tile request, the updates in flight,
both banks' state, whether half accumulated or half emitted, and all 2,048
column flags are cleared, and the next group goes to bank 0. An update
reads and writes back its whole word, so the other column's half may hold a
value of an earlier row, or none after a reset. A column whose flag is clear
is emitted as zero whatever its half holds, so such a value never leaves.

Arithmetic
==========

The value unit, the reducer, the merge-accumulator and the reference model
use the same rules.

* FP32 follows IEEE 754 binary32 with round to nearest even. Subnormal
  inputs and results are fully supported (gradual underflow), never flushed.
* Every NaN result is the canonical NaN 0x7FC00000, whatever the inputs.
  Infinities behave as in IEEE 754 (inf - inf and 0 x inf give NaN).
* x + (-x) is +0, and (-0) + (-0) is -0.
* MAX and MIN give NaN if either input is NaN. max(+0, -0) is +0 and
  min(+0, -0) is -0. Otherwise they return the larger or smaller input.
* BF16 widens to FP32 by appending 16 zero bits, which is exact. INT16 is
  sign-extended to INT32.
* INT32 add and multiply keep the low 32 bits. INT32 MAX and MIN compare as
  signed numbers.

The product of two BF16 values has at most 16 significant bits, so it is
exact in FP32 whenever it lies in the normal or subnormal range. With exact
products and n - 1 correctly rounded additions with gradual underflow, the
sum of n products meets the error bound of the test plan whatever the order
of the additions. Flushing subnormals would break both properties (a single
product 2^-70 x 2^-70 = 2^-140 would become 0), so the FP32 cells carry the
extra normalization shifts within their pipelines (two stages for the adder,
three for the multiplier).

Fused MTTKRP multiplies an FP32 partial row by a BF16 value of C, and that
product is rounded. Each rounded product counts as one more rounding in the
bound, so for an output of A with N triple products that come from R rows
of cluster 0, the bound is taken with n = N + R (see the test plan).

Operation order
---------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Order
   * - Value unit
     - One operation, op(a, b), on the widened operands
   * - Reducer
     - Element i of a fiber (counting from 0) goes to accumulator i mod 4.
       The first element of an accumulator is stored as it is, and later
       ones are combined with it in arrival order (acc = acc op x). At the
       S0 the result is (acc0 op acc1) op (acc2 op acc3), where an
       accumulator that received no element is left out rather than taken as
       zero: one element gives that element's bits unchanged, two give
       acc0 op acc1, and three give (acc0 op acc1) op acc2
   * - Merge-accumulator, sorted
     - Leaves are numbered as in `Sorted mode`_. The values of equal
       coordinates are added up the fixed tree (l0 + l1), (l2 + l3),
       (l4 + l5), (l6 + l7), then pairs of those, then the root, the lower
       side first. A leaf without the coordinate is left out. A spill is
       leaf 0 of the group's next pass
   * - Merge-accumulator, dense
     - The first contribution to a column is stored as it is, and later ones
       are added in arrival order. A column with no contribution gives +0

Kernel mappings
===============

Each mapping is a primitive graph. Routes are given as destination from
source, with the crossbar numbers of *Finback-SpTA interface*. Unused
destinations are unrouted and unused outputs have their enable bit clear.

Inner-product SpMSpM
--------------------

X = B x C in one cluster. B is stored as two compressed levels (i, then k)
with values, and C is stored transposed, as two compressed levels (j, then k)
with values. X is written as two compressed levels (i, then j) with FP32 or
INT32 values. A row of B whose products are all empty gives an empty j fiber.

.. list-table::
   :header-rows: 1
   :widths: 16 34 22 28

   * - Unit
     - Configuration
     - Inputs
     - Outputs
   * - Scanner 0 (Bi)
     - COMPRESSED, root ONCE, B level i
     - none
     - out0 to writer 0 crd, out1 to scanner 1 and repeater 0 ref (fork)
   * - Scanner 1 (Cj)
     - COMPRESSED, root PER_TOKEN, C level j
     - scanner 0 out1
     - out0 to repeater 0 signal and dropper outer (fork), out1 to scanner 3
   * - Repeater 0
     -
     - ref from scanner 0 out1, signal from scanner 1 out0
     - scanner 2
   * - Scanner 2 (Bk)
     - CMP_VALUE, B level k and values
     - repeater 0
     - out0 to intersect 0 crd0, out1 to intersect 0 ref0
   * - Scanner 3 (Ck)
     - CMP_VALUE, C level k and values
     - scanner 1 out1
     - out0 to intersect 0 crd1, out1 to intersect 0 ref1
   * - Intersect 0
     - intersection, all outputs enabled
     - scanners 2 and 3
     - crd to dropper inner, ref0 to value 0 a, ref1 to value 0 b
   * - Value unit 0
     - MUL, BF16 x BF16 (or INT16 x INT16)
     - intersect 0 ref0, ref1
     - reducer 0
   * - Reducer 0
     - ADD, FP32 (or INT32), ``empty_zero`` clear
     - value unit 0
     - writer 1 val
   * - Dropper
     - ``outer_en`` set, ``inner_en`` clear
     - outer from scanner 1 out0, inner from intersect 0 crd
     - outer to writer 1 crd
   * - Writer 0
     - WRITE_CRD, X level i
     - scanner 0 out0
     - X i segments and coordinates
   * - Writer 1
     - WRITE_CRD_VAL, ``val_wide``, X level j
     - dropper outer, reducer 0
     - X j segments, coordinates and values

Routes: 1 from 1, 16 from 1, 4 from 0, 17 from 2, 20 from 2, 3 from 3, 2 from
14, 8 from 4, 9 from 5, 10 from 6, 11 from 7, 21 from 8, 22 from 9, 23 from
10, 26 from 18, 7 from 20, 6 from 16. Writers 0 and 1 are the sinks.

For each row p of B, scanner 1 emits the whole j level of C, the repeater
emits p once per j, and scanners 2 and 3 walk row p of B and row j of C. The
intersection gives the products of one (i, j) pair as one fiber, the reducer
sums it, and the dropper removes the j whose fiber was empty, in step with
the reducer, which emits nothing for it.

Row-wise SpMSpM
---------------

X = B x C with both operands stored by rows, B as two compressed levels (i,
then k) with values and C as a dense row level and a compressed level j
with values. Because C's row level is dense, a coordinate k of B is also the
reference of row k of C. X is written as two compressed levels (i, then j)
with FP32 or INT32 values.

.. list-table::
   :header-rows: 1
   :widths: 16 34 22 28

   * - Unit
     - Configuration
     - Inputs
     - Outputs
   * - Scanner 0 (Bi)
     - COMPRESSED, root ONCE, B level i
     - none
     - out0 to writer 0 crd, out1 to scanner 1
   * - Scanner 1 (Bk)
     - CMP_VALUE, B level k and values
     - scanner 0 out1
     - out0 to scanner 2, out1 to repeater 0 ref
   * - Scanner 2 (Cj)
     - CMP_VALUE, C level j and values
     - scanner 1 out0
     - out0 to repeater 0 signal and merge crd (fork), out1 to value 0 b
   * - Repeater 0
     -
     - ref from scanner 1 out1, signal from scanner 2 out0
     - value 0 a
   * - Value unit 0
     - MUL, BF16 x BF16 (or INT16 x INT16)
     - repeater 0, scanner 2 out1
     - merge val
   * - Merge
     - SORTED, FP32 (or ``int``), ``crd_en`` and ``val_en`` set, a SPILL
       region
     - crd from scanner 2 out0, val from value unit 0
     - crd to writer 1 crd, val to writer 1 val
   * - Writer 0
     - WRITE_CRD, X level i
     - scanner 0 out0
     - X i segments and coordinates
   * - Writer 1
     - WRITE_CRD_VAL, ``val_wide``, X level j
     - merge crd and val
     - X j segments, coordinates and values

Routes: 4 from 0, 1 from 1, 2 from 2, 16 from 3, 17 from 4, 28 from 4, 23
from 5, 22 from 14, 29 from 18, 6 from 22, 7 from 23. Writers 0 and 1 are
the sinks.

For each row i, scanner 1 emits the k coordinates and values of row i of B,
and scanner 2 emits row k of C for each k, raising each stop by one level.
The repeater spreads B(i, k) over row k, and value unit 0 forms the partial
row B(i, k) x C(k, :). The partial rows of one row i arrive at the merge as
one group, ended by S1, which the merge sums into row i of X. A row of B
that is stored but empty gives a bare S1 and so an empty j fiber, and a k
whose row of C is empty gives an empty fiber, which the merge ignores.

SpMM
----

X = B x C with C dense, K x N, for N of 64, 128 and 512, in the row-wise
form. The graph is the row-wise SpMSpM graph with three changes: scanner 2
is DENSE_VAL with DIM = N and reads row k of C from a dense value array, the
merge is in dense mode with ``columns`` = N and ``crd_en`` clear, and writer
1 is WRITE_DENSE and takes only the merge's value output (route 6 is
unrouted). Writer 0 writes X level i, and writer 1 writes N values for each
stored row i, zeros for a stored row of B that is empty. While C sits in the
level buffer, it must fit one region (see `Largest job shapes`_).

X's value array is placed in a tile other than C's (the tile of C's value
array, or of its GATHER region in the gathered form). Writer 1 appends the
N/2 words of a row of FP32 or INT32 values there and the drain pops them
again, N accesses in a row that takes at least N + 2 cycles. In C's tile the
N/4 words of each row of C that scanner 2 reads would share the port as
well, 1.25 N accesses for a row of B with one nonzero, and such a row would
take at least 1.25 N cycles (80 instead of 66 at N = 64).

With C in the level buffer, a row of B with n nonzeros takes at least
n (N + 1) + 1 cycles, because scanner 2 emits N values and an S0 for each
nonzero and one S1 for the row, and the merge takes one input pair a cycle.
The job adds the fill of C, which starts after the read latency L and runs
at one word a cycle into C's tile, K N / 4 cycles for 16-bit values (2,048
at K = 128 and N = 64). A row of B waits until its row of C has been
filled, so with k spread evenly over C nearly every row waits for the whole
fill. After the last row has left the merge (N + 1 cycles), the job waits
for the write response of its last burst, W cycles. A job with r stored
rows of B and z nonzeros therefore takes about
T = L + K N / 4 + z (N + 1) + r + N + 1 + W cycles and runs at z N / T
multiplies a cycle. At L = W = 400, K = 128 and N = 64, 205 nonzeros in
204, 191 or 124 stored rows give T = 16,442, 16,429 or 16,362 cycles, that
is 0.798, 0.799 or 0.802 multiplies a cycle. A row whose row of C arrives
early runs during the fill, so a job can end somewhat sooner than T. In
the first of these jobs the fill and the two latencies make up 17% of T
and the stops 2.5%.

In the gathered form C stays in memory. K is limited by the stream's
32-bit length, which bounds K times the row stride to 4 GB (K up to
4,194,303 for N = 512 BF16 rows packed at a 1,024-byte stride). Scanner 2
is in GATHER mode with DIM = N and its VAL array in a GATHER region, and
read stream g is a GATHER stream from DMA gather input 0 into that region,
with row length 2N bytes for BF16 and INT16, or 4N with ``val_wide``
(rounded up to 32), and the stride of C's rows. Scanner 1 out0 is a fork to scanner 2
and DMA gather input 0 (route 38 from 2), and the cluster's gather sink
bit is set. The rest of the graph is unchanged.

SpMM also runs in the inner-product form: the inner-product SpMSpM graph
with C transposed and stored dense, scanner 1 in DENSE mode with DIM = N
and scanner 3 in DENSE_VAL mode with DIM = K. This takes K cycles per output
element. The row-wise form takes about max(n, 1) cycles per output element
for a row of B with n nonzeros, because the merge takes the n x N products
of a row while the N values of the row before leave (see `Rate and
latency`_).

A gathered job adds its start and end to the merge's time: the fills of B's
levels and the first gathered row each take a memory round trip before the
first multiply, and the last row of X is written after the last one. At 400
cycles of read latency this is about 1,300 cycles a job, so eight rows of B
with 41 nonzeros each at N = 64 run at about 0.90 multiplies a cycle, where
the merge alone would allow 0.96.

SDDMM
-----

X = M o (A x B^T), with M a sparse mask and A (I x K) and B (J x K) dense.

.. list-table::
   :header-rows: 1
   :widths: 16 34 22 28

   * - Unit
     - Configuration
     - Inputs
     - Outputs
   * - Scanner 0 (Mi)
     - COMPRESSED, root ONCE
     - none
     - out0 to writer 0 crd and repeater 0 ref (fork), out1 to scanner 1
   * - Scanner 1 (Mj)
     - CMP_VALUE, mask level j and values
     - scanner 0 out1
     - out0 to repeater 0 signal, scanner 3 and writer 1 crd (fork), out1 to
       value 1 b
   * - Repeater 0
     -
     - ref from scanner 0 out0, signal from scanner 1 out0
     - scanner 2
   * - Scanner 2 (A row i)
     - DENSE_VAL, DIM = K, out0 disabled
     - repeater 0
     - out1 to value 0 a
   * - Scanner 3 (B row j)
     - DENSE_VAL, DIM = K, out0 disabled
     - scanner 1 out0
     - out1 to value 0 b
   * - Value unit 0
     - MUL
     - scanners 2 and 3
     - reducer 0
   * - Reducer 0
     - ADD
     - value unit 0
     - value 1 a
   * - Value unit 1
     - MUL
     - reducer 0, scanner 1 out1
     - writer 1 val
   * - Writer 0, 1
     - WRITE_CRD (X level i), WRITE_CRD_VAL (X level j)
     -
     -

Coordinates i and j serve directly as references into the dense rows of A
and B. X has exactly the sparsity of M.

In the gathered form A and B stay in memory. Scanners 2 and 3 are in
GATHER mode with DIM = K, each with its VAL array in a GATHER region that
a GATHER stream fills: the repeater's output is a fork to scanner 2 and
DMA gather input 0 (route 38 from 14), and scanner 1 out0 is a fork that
also feeds DMA gather input 1 (route 39 from 2). Row i of A is read once
for each nonzero of mask row i, because the repeater emits i once for each
of them. A mask row with no nonzeros gives a bare S0 at scanner 1 and no
reference to either gather input.

Value unit 0 takes one pair of row values a cycle, and each row pair ends
with an S0, so gathered SDDMM runs at most at K / (K + 1) multiplies a
cycle, less a start and end of about 1,300 cycles a job as in SpMM.

Element-wise add and multiply
-----------------------------

X = B + C or X = B o C, with both operands as two compressed levels.

.. list-table::
   :header-rows: 1
   :widths: 16 34 22 28

   * - Unit
     - Configuration
     - Inputs
     - Outputs
   * - Scanners 0, 1 (Bi, Ci)
     - COMPRESSED, root ONCE
     - none
     - out0 and out1 to intersect 0 side 0 and side 1
   * - Intersect 0
     - union (add) or intersection (multiply)
     - scanners 0 and 1
     - crd to writer 0, ref0 to scanner 2, ref1 to scanner 3
   * - Scanners 2, 3 (Bj, Cj)
     - CMP_VALUE
     - intersect 0 ref0, ref1
     - out0 and out1 to intersect 1 side 0 and side 1
   * - Intersect 1
     - union (add) or intersection (multiply)
     - scanners 2 and 3
     - crd to writer 1 crd, ref0 to value 0 a, ref1 to value 0 b
   * - Value unit 0
     - ADD or MUL
     - intersect 1 ref0, ref1
     - writer 1 val
   * - Writer 0, 1
     - WRITE_CRD (X level i), WRITE_CRD_VAL (X level j)
     -
     -

In a union an EMPTY reference gives an empty fiber at scanner 2 or 3, and an
EMPTY value reads as zero at the value unit. For multiply, a row whose
intersection is empty is kept as an empty j fiber. The dropper cannot remove
it here, because the value stream would keep the fiber's S0.

Fused MTTKRP
------------

A(i, j) = sum over k and l of B(i, k, l) x C(k, j) x D(l, j). B is stored as
three compressed levels (i, k, then l) with values, and C (K x J) and D
(L x J) are dense value arrays, row after row. A is written as a compressed
level i and J dense FP32 or INT32 values for each stored i. The job uses two
logical clusters joined by lanes 0 to 2, and both merge-accumulators run in
dense mode with ``columns`` = J.

Logical cluster 0 scans B and, for each (i, k), accumulates the row
sum over l of B(i, k, l) x D(l, :) in its merge-accumulator. Scanner 3 reads
row l of D for each coordinate l, so its streams hold four stop levels. Each
(i, k) is one group of the merge, ended by S1, and the merge emits its row of
J values. The rows, the k coordinates and the i coordinates cross the ring
on lanes 0, 1 and 2.

.. list-table:: Logical cluster 0
   :header-rows: 1
   :widths: 16 34 22 28

   * - Unit
     - Configuration
     - Inputs
     - Outputs
   * - Scanner 0 (Bi)
     - COMPRESSED, root ONCE, B level i
     - none
     - out0 to lane 2, out1 to scanner 1
   * - Scanner 1 (Bk)
     - COMPRESSED, B level k
     - scanner 0 out1
     - out0 to lane 1, out1 to scanner 2
   * - Scanner 2 (Bl)
     - CMP_VALUE, B level l and values
     - scanner 1 out1
     - out0 to scanner 3, out1 to repeater 0 ref
   * - Scanner 3 (D row l)
     - DENSE_VAL, DIM = J, D values
     - scanner 2 out0
     - out0 to repeater 0 signal and merge crd (fork), out1 to value 0 b
   * - Repeater 0
     -
     - ref from scanner 2 out1, signal from scanner 3 out0
     - value 0 a
   * - Value unit 0
     - MUL, BF16 x BF16 (or INT16 x INT16)
     - repeater 0, scanner 3 out1
     - merge val
   * - Merge
     - DENSE, ``columns`` = J, FP32 (or ``int``), ``val_en`` set,
       ``crd_en`` clear
     - crd from scanner 3 out0, val from value unit 0
     - val to lane 0
   * - Ring stop
     - lanes 0, 1 and 2 INJECT
     - destinations 30, 31, 32
     -

Routes: 1 from 1, 2 from 3, 3 from 4, 16 from 5, 17 from 6, 28 from 6, 23
from 7, 22 from 14, 29 from 18, 30 from 23, 31 from 2, 32 from 0. The
cluster has no sink.

Logical cluster 1 reads row k of C for each k coordinate, so its scanner's
streams have the structure of the rows that arrive on lane 0, and its value
unit pairs them token for token. Each i is one group of its merge, whose row
is row i of A.

.. list-table:: Logical cluster 1
   :header-rows: 1
   :widths: 16 34 22 28

   * - Unit
     - Configuration
     - Inputs
     - Outputs
   * - Ring stop
     - lanes 0, 1 and 2 EJECT
     -
     - sources 24, 25, 26
   * - Scanner 0 (C row k)
     - DENSE_VAL, DIM = J, C values
     - lane 1
     - out0 to merge crd, out1 to value 0 b
   * - Value unit 0
     - MUL, FP32 x BF16 (or INT32 x INT16)
     - lane 0, scanner 0 out1
     - merge val
   * - Merge
     - as in logical cluster 0
     - crd from scanner 0 out0, val from value unit 0
     - val to writer 1 val
   * - Writer 0
     - WRITE_CRD, A level i
     - lane 2
     - A i segments and coordinates
   * - Writer 1
     - WRITE_DENSE, ``val_wide``
     - merge val
     - A values

Routes: 0 from 25, 28 from 0, 23 from 1, 22 from 24, 29 from 18, 7 from 23,
4 from 26. Writers 0 and 1 are the sinks.

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - Lane
     - Stream
     - Tokens for one stored i
   * - 0
     - Merge values of logical cluster 0
     - J values and S0 for each k, then S1. S2 and done at the end
   * - 1
     - Scanner 1 out0 (k)
     - One coordinate for each k, then S0. S1 and done at the end
   * - 2
     - Scanner 0 out0 (i)
     - The coordinate i. S0 and done at the end

Merge 0 sets the pace. Each (i, k) group takes its pairs, then emits its row
of J values (see `Rate and latency`_), and logical cluster 1 takes each row
as it arrives.

An (i, k) whose l fiber is empty reaches merge 0 as a bare S1 and gives a
row of zeros. A stored i whose k fiber is empty reaches merge 1 as a bare
S1 and gives a row of zeros in A. An entirely empty B gives an empty i
level and no values.

Value unit 0 of logical cluster 1 multiplies an FP32 row value by a BF16
value of C. Unlike the BF16 products, this product can need more than 24
significant bits and is rounded, once for each row that holds a product.
The test plan counts these roundings in the error bound. C and D must each
fit one region (K x J and L x J BF16 values at most 16,384), and B's arrays
and D share the four tiles of logical cluster 0.

Deadlock freedom
================

A fork delivers each token to all its branches and takes the next token only
when all branches have taken the current one. A fork is reconvergent when two
of its branches meet again at one unit (the join). The join takes tokens from
its inputs in an order fixed by the streams, so it can wait on one branch
while the other is full. Deadlock needs a cycle: the join waits on the slow
branch for a token derived from a source token that the fork cannot yet
deliver, because the fast branch is full of tokens that the join will only
take later.

The lead of a fork is the most tokens that the fast branch must hold, taken
from the source but not yet consumed by the join, for the slow branch to
produce the token the join waits for. A fork cannot deadlock when the fast
branch holds its lead. Each branch holds at least a crossbar destination
stage of two entries and a primitive input FIFO of four, so six tokens, plus
the output register and input FIFOs of the units on it. The reference input
of repeater 0, input b of both value units and input 0 of writer 1 hold 16
entries, so a branch that ends there holds 18. A branch that ends at a
GATHER scanner holds 20 (see `Gather streams`_). The Held column gives that
count for the short branch. The two outputs of one unit behave as
a fork, since a unit moves on only when its outputs have
taken the current token.

.. list-table:: Inner-product SpMSpM
   :header-rows: 1
   :widths: 20 20 28 14 8 10

   * - Fork
     - Short branch
     - Long branch
     - Join
     - Lead
     - Held
   * - Scanner 0 out1
     - repeater ref
     - scanner 1, repeater signal
     - Repeater 0
     - 1
     - 18
   * - Scanner 1 out0
     - dropper outer
     - repeater, scanner 2, intersect 0, dropper inner
     - Dropper
     - 1
     - 6
   * - Scanner 1 out0 and out1
     - scanner 3
     - repeater, scanner 2
     - Intersect 0
     - 1
     - 7
   * - Intersect 0 outputs
     - dropper, writer 1 crd
     - value unit, reducer, writer 1 val
     - Writer 1
     - 1
     - 19

In each case the join waits for the slow branch to produce tokens derived from
the source token that it already holds on the fast branch, because each join
pairs its inputs in stream order (one reference with one signal fiber, one
outer coordinate with one inner fiber, one fiber of coordinates with one fiber
of values). That source token has been delivered to both branches, so a lead
of one token suffices, and no lead grows with the data. For full throughput
the fast branch should hold as many tokens as the slow branch's extra latency,
which is at most six in this mapping.

.. list-table:: Other mappings
   :header-rows: 1
   :widths: 20 20 28 14 8 10

   * - Fork
     - Short branch
     - Long branch
     - Join
     - Lead
     - Held
   * - Row-wise: scanner 2 out0
     - merge crd
     - repeater, value unit, merge val
     - Merge
     - 1
     - 18
   * - Row-wise: scanner 1 out0 and out1
     - repeater ref
     - scanner 2, repeater signal
     - Repeater 0
     - 1
     - 18
   * - Row-wise: scanner 2 out0 and out1
     - value unit 0 b
     - repeater signal, repeater, value unit 0 a
     - Value unit 0
     - 1
     - 18
   * - SDDMM: scanner 0 out0 and out1
     - repeater ref
     - scanner 1, repeater signal
     - Repeater 0
     - 1
     - 18
   * - SDDMM: scanner 1 out0 and out1
     - writer 1 crd, value unit 1 b
     - repeater, scanners 2 and 3, value unit 0, reducer, value unit 1 a
     - Value unit 1, writer 1
     - 1
     - 18
   * - Element-wise: intersect 0 outputs
     - scanner 3
     - scanner 2
     - Intersect 1
     - 1
     - 7
   * - Element-wise: intersect 1 outputs
     - writer 1 crd
     - value unit, writer 1 val
     - Writer 1
     - 1
     - 19
   * - MTTKRP: scanner 1 out0 and out1
     - lane 1, scanner 0 and value unit 0 b of cluster 1
     - scanners 2 and 3, repeater, value unit 0, merge, lane 0, value unit 0
       a of cluster 1
     - Value unit 0 of cluster 1
     - 1
     - 14
   * - MTTKRP: scanner 2 out0 and out1
     - repeater ref
     - scanner 3, repeater signal
     - Repeater 0
     - 1
     - 18
   * - MTTKRP: scanner 3 out0
     - merge crd
     - repeater, value unit 0, merge val
     - Merge
     - 1
     - 18
   * - MTTKRP: scanner 3 out0 and out1
     - value unit 0 b
     - repeater signal, repeater, value unit 0 a
     - Value unit 0
     - 1
     - 18
   * - MTTKRP: scanner 0 out0 and out1 of cluster 1
     - merge crd
     - value unit 0 b, value unit 0, merge val
     - Merge of cluster 1
     - 1
     - 18

Units without a cluster in the MTTKRP rows belong to logical cluster 0.
The row-wise rows hold for SpMSpM and SpMM alike. The value branch of
scanner 2 out0 is 10 cycles longer than the coordinate branch (the
repeater's two cycles, the value unit's six and two more hops), so the
merge-accumulator's coordinate input holds 16 entries instead of four. With
four, the fork ran at about half a token a cycle. In the same way the
references of scanner 2 out0 reach value unit 0 a through the repeater,
while its values reach input b directly, and with four entries at input b
the scanner gave eight tokens in nine cycles, because the loop from a
token's entry into input b to the room that its partner frees there is
longer than six tokens. Input b therefore holds 16 entries. The merge-accumulator
takes its coordinate and value inputs as pairs, one token of each, so it
waits on the value branch only for the partner of the coordinate it already
holds. What else holds its inputs back (a pass waiting for a free bank, a
dense group waiting for its bank's previous row to leave) depends only on
the merge's own tree and on writer 1 taking its output, never on either
input branch, so the lead stays at one token.

A gather fork (the same references to a gather stream and to the scanner
that reads the gathered rows) cannot deadlock. Its gather branch joins its
scanner branch only through the region. The gather front end takes a
reference as soon as the region has room for its row, and the room runs
out only while the region holds rows that the scanner has not yet read. The
scanner reads them in order as their references reach it over its own
branch, because every reference that reached the gather front end was taken
from the fork, so it has reached, or will reach, the scanner's input FIFO
too. Room is therefore freed without any token of the fork beyond those
already delivered to both branches, which is a lead of one token, and the
region must hold at least one row, which the configuration check enforces
(code 10). Reads behind a stalled scanner wait for room, and the ones in
flight land. The deeper inputs that let a gather stream run ahead (see
`Gather streams`_) only raise the Held counts of the forks, so the lead of
one token still suffices.

In gathered SDDMM the scanners' outputs meet at value unit 0, so scanner 3
frees its rows only while scanner 2 keeps pace, and scanner 2's input comes
from the repeater, whose signal is a branch of the same scanner 1 fork that
gather input 1 holds. Both gathers reserve rows in pair order. For the
oldest pair p not yet joined, the signal j_p has reached every branch of the
fork before scanner 3 could read its row, so each full region's oldest row
belongs to p or later, and both of p's rows are reserved or waiting at
their front ends with room already counted. The pair is then joined, a row
of each region is freed, and the fork moves on. A gather branch stalled for any time, for example by a
consumer of the scanner's output that stalls for thousands of cycles,
therefore holds the fork only as long as the stall lasts.
Descriptors outside the documented mappings may deadlock, and the watchdog
then ends the job.

Forks across the ring
---------------------

A branch may cross the ring, for example when both branches of a fork in
cluster 0 meet at a join in cluster 1, one over lane 0 at once and the other
through units of cluster 0 and then over lane 1. Because every stream has lanes of its own, a ring crossing adds latency and
buffering to its branch and never a dependency on another stream. A branch
that crosses h hops holds 6h + 2 tokens more than it would inside one
cluster (the inject destination stage, then four link entries and two
arrival entries per hop), so its Held count only grows, and the lead of one
token still suffices. A fork therefore cannot deadlock through the ring.

In fused MTTKRP both branches of the fork at scanner 1 cross the ring, the
short one on lane 1 (14 tokens with its destination stage and input FIFO)
and the long one as the rows of merge 0 on lane 0. The join, value unit 0 of
logical cluster 1, pairs the row of one (i, k) with the fiber that its
scanner 0 reads for the same k, and both derive from the one token that
scanner 1 emitted for that k. Scanner 0's outputs form a fork that does not
reconverge: out0 reaches writer 0 of logical cluster 1 on lane 2, and out1
feeds the rest of the graph. While writer 0 stalls (its output region full
and the write path held), lane 2 fills back to scanner 0, the graph drains
the references that scanner 0 has delivered, and the fork moves again as
soon as the writer's region has room.

The ring does cost throughput when the slow branch crosses it and the fast
one does not. The slow branch's extra latency is 3h + 1 cycles (the eject
source to destination hop included), so for full throughput the fast
branch must hold that many more tokens than the join consumes while it
waits. A shortfall slows the fork and never stops it. A branch whose
eject stalls fills its lane back to the fork, as a stalled branch inside one
cluster fills its destination stages.

Write drain
-----------

A write burst is picked on the count that its writer reports, which counts
an element only once its word has been appended to the region (see
`Writer`_). Every word of a picked burst is then in its region, so a pop
never waits at the head of its tile's drain queue. The tile's round robin
has nine clients, so a pop at the head waits at most eight cycles for its
grant (see `Level-buffer tile`_). A drain engine therefore moves through its
bursts whatever the writers do, and a writer whose port waits for room in a
full region gets it. A region that its array can outgrow holds at least
eight lines, because the configuration check rejects a smaller one. When
such a region is full, either some of its words belong to a picked burst and
leave with it, or the words of the stream's next burst are all in the
region, counted and ready to be picked. The pick then waits only for engine
room and a staging buffer, which the engines and W free.

These arguments hold for a configuration that keeps the placement rules of
*Finback-SpTA interface*, "Unit registers". The configuration check enforces
them (codes 16 to 19), and a job that breaks one is rejected before it starts.

A word granted in cycle g is held by the region from g + 1 and counted in
the writer's count register in g + 1. The DMA's input register has it in
g + 2, the stream's array size in g + 3, and its next burst and request
registers in g + 4 (see `Write pick`_). The earliest pick on that count is in g + 4, so the burst's
first pop reaches the drain port after g + 4. A burst that runs to its
256-byte boundary is picked on the count alone, the level's last burst
included. Only a burst that ends short of its boundary waits for the final
flag, which passes the same registers one cycle behind the last grant's
count (see `Writer`_), so it is picked in g + 5 at the earliest and the
last word, partly filled or not, is in its region by then. In the cycles
between, a whole burst of another stream can be picked first, and the short
burst then queues behind it when both drain through one engine. Both
classes read the same counts, so the rule holds for urgent and normal jobs
alike.

A burst covers exactly the words of its beats, so a burst that starts on a
boundary takes 32 pops and the first burst of an unaligned array fewer. The
last beat of an array takes ceil(b / 8) pops, where b is the array's bytes
in that beat, so a one-entry array of 32-bit segments takes one pop. The
beat's lanes past the last pop are not filled, and their bytes are strobed
off and driven as zero (see `Fiber DMA`_).

Take writer 0 in WRITE_CRD with its segment and coordinate arrays in regions
of one tile, the segment region eight lines long and full, and a segment
word in the writer's port. The engine holds a coordinate burst ahead of the
segment burst. The coordinate burst was picked only when all its words were
in their region, so its pops are granted one after another, and the segment
burst follows. Its first pop frees a word of the segment region, the port's
append becomes eligible, and the coordinate words behind it in the writer
move on. If the count counted words still in the writer, the coordinate
burst could wait at the head for a word that queues behind the segment word,
while the pops that would free the segment region queue behind it, and the
job would stop until the watchdog ended it.

A job end flushes the writer's counts, word FIFOs and port register in the
same cycle in which the tiles empty their queues and the DMA drops the job's
streams and engine bursts (E + 3). The tile holds back the grant of the
flush cycle, so no append of that cycle is counted. The count path is
cleared as follows, and no count or final flag of the ended job reaches a
stream of the next job:

* The writer's count and final flag read zero from E + 4, and the DMA's
  input register, which carries no job number, from E + 5.
* A stream's array size, tail and final flag are held at zero while the
  stream is not active and in the cycle of its load, its total less two
  bursts at -16 (see `Write pick`_), and its next burst is
  computed and picked only while the stream is active. The discard clears
  the stream's active bit in E + 3.
* A job started on the cluster in S = E + 1, the earliest, loads write
  stream s at the end of S + 6 + s = E + 7 + s (see `Stream tables`_). The
  stream takes its first count in E + 8 + s from the input register, which
  then holds the writer's count of E + 7 + s. That count is zero or the new
  job's own, so the input register has held no count of the ended job for
  at least three cycles when the stream first reads it.

The reported count lags the element's take by the word's time in the
writer's FIFO and port register, so each burst, the level's last burst
included, is picked that much later than on the count of taken elements.
A level therefore ends a few cycles later than with that count.

Watchdog limit
--------------

WDOG_LIMIT must exceed the longest interval in which a running job can
legally move no token and no AXI beat. While a fork branch stalls, even for
thousands of cycles, the other branch drains and moves tokens, so the
counter restarts. A bitvector scanner that walks the 1,023 empty words of a
sparse fiber at DIM 65,536, or a writer that appends its zero words, moves
no token for about 3,100 cycles among three clients of a tile, far below
the limit. What remains is a job that waits only on memory. The worst
case is a normal job under sustained urgent load, and its bound is built from
the terms below. They assume at most 400 cycles of read latency, as in the
testbench, and leave out any time in which the memory holds ``ARREADY`` low
or a response back.

.. list-table::
   :header-rows: 1
   :widths: 42 40 18

   * - State of the job
     - Next event that restarts its counter
     - Cycles
   * - A read burst of the job in flight
     - Its next R beat
     - 400
   * - Beats of the job in the reorder buffer
     - One is written to its tile, and a reader moves tokens
     - 1,063
   * - No read of the job in flight or buffered
     - Its next address on AR
     - 127,200

A beat in the reorder buffer waits at most 39 cycles for room in its fill
queue. A slot of the DMA's fill queue frees when the last of its four words
is sent to the tile port, and each word needs a credit from the grant of a
word ahead of it in the tile's queue (see `Tile ports`_). A fill word at
the head of the queue waits at most eight cycles for its grant, the bound
that *Finback-SpTA interface*, "Where requests meet", gives for every tile
client, so the tile grants one at least every nine cycles and the fourth
grant comes within 36 cycles, and its credit frees the slot three cycles later. After that the
beat waits at most for one beat of each of the other 63 data streams, and
each normal beat leaves within 16 cycles of being chosen, because the normal
class gets at least one delivery in 16 (see `Tag classes`_). This gives
39 + 64 x 16 = 1,063 cycles.

A stream without a tag waits for a grant. Ahead of it are at most 56 grants
to the urgent class beyond those that only replace urgent tags (the urgent
class then holds its cap), one grant to each of the other 63 normal streams
(round robin), and one normal command read before each of these 64 data
grants, because a command read never takes two normal grants in a row while
a fill waits. Ring-entry reads and descriptor bursts count alike here, so
the stream is granted by the 184th tag to free. A normal tag frees within
691 cycles of the previous one: 400 cycles for its data, then eight beats
into its tile. The credit path adds three cycles once, and the beats then
free their fill-queue slots at one per 36 cycles, so the eight take at most
3 + 8 x 36 = 291 cycles. This gives 184 x 691 = 127,144 cycles, rounded up
to 127,200 in the table.

A gather stream that runs ahead keeps more rows in flight, up to the 18
references that the other branches of its fork hold, but each row still
lands within the terms above, so run-ahead adds no term. The longest legal
stall is therefore below 130,000 cycles, and the reset
value of WDOG_LIMIT (1,000,000) is more than seven times that. The bound is
loose, because it lets every term take its worst value at once. A finished
job waiting for a pending-completion entry is not counted, because its
watchdog stops once its sinks and writes are done.

Command processor
=================

Each class has its own front end, made of an entry fetcher and a loader.
The fetcher reads ring entries as soon as TAIL moves past them, without
waiting for the loader or for a job number, and holds up to four entries
read and not yet taken by the loader. The loader takes these entries in ring
order, one job at a time. It takes a job number, reads the descriptor,
checks the header, allocates clusters, loads the shadow configuration one
entry a cycle and hands the job to the job controller. Descriptor entries
are read in bursts of up to eight beats into a buffer of 128 beats, so
loading runs at one write a cycle once the first beat has arrived, at up to
400 cycles of read latency, while the class finds 13 tags for its descriptor
bursts (see `Tag classes`_).

Ring-entry reads and descriptor bursts of a class leave the front end
through a request port for each kind, and each port has its own slice at the
DMA's input. The DMA holds one request of each kind per class behind the
slices and takes the entry read from its slice first when both wait, so an
entry read never waits behind a descriptor burst that is waiting for a tag,
and it issues the entry read first. Both kinds share the class's command stream, so their beats return in
the order their addresses were issued. Each beat carries an entry bit, taken
from its tag, by which the front end routes it to the fetcher or the loader.

A job controller tracks up to one running and one loaded job per cluster,
starts a loaded job in the cycle after its clusters are idle, and ends one
job a cycle. The watchdogs run per running job. A completion engine takes
one ended job at a time from the heads of the two pending buffers, urgent
first among those whose reads and writes are done, and writes its summary
and record before it takes the next.

STATUS shows a class busy while HEAD differs from TAIL or while one of its
jobs is held anywhere between its entry read and the publication of its
record. Besides the front end, the job controller and the pending buffer,
this counts the loader's load register and the job controller's end
register, because each of them alone holds the job for the one cycle of
its hand-over.

The fetcher keeps its read index apart from HEAD, which advances as each
entry arrives. A SIZE write clears both and takes the number of entry reads
still in flight, counted apart from the ring's index mask. Those entries
arrive first and load as usual, but HEAD of the new ring stays at 0 until
its own entries arrive. Each entry read keeps the address it was issued
with in a queue of four, and an entry that fails reports that address,
because the ring's base and index may be written while its read is in
flight. In the same way the completion engine marks a record
whose write was issued before a CQ_SIZE write, or in its cycle. Its
response still sets the interrupt bits and frees the job, but CQ_TAIL of
the new ring does not move, and a clear in the cycle of a response wins
over the advance. FATAL_ADDR takes the address with which the failed record
was issued.

Ends and starts against the boundary latency
--------------------------------------------

The job controller decides ends and starts in its own cycles, and every
cycle below is counted from the cycle of that decision. A job that ends in
cycle E has its flush and discard in the output registers in cycle E + 1,
and they act at the clusters, the ring links and the DMA in cycle E + 3.
A start decided in cycle S is in the output register in S + 1 and acts at
the clusters in S + 3 and at the DMA in S + 4, which loads read stream s and
write stream s of each cluster in S + 6 + s. The clusters are free for the controller in the cycle after
the end, so a loaded job can start on them in S = E + 1.

The controller reads the end conditions and the stream errors of a started
job from S + 6 on, the fifth cycle after its start is in the output
register. A value read there left the clusters' units in S + 4, the first
cycle in which the new active copy drives sinks done and the error register,
so the earlier cycles, which can still show the flushed job or the idle
configuration, are never read. The guard has no cycle of margin on the
cluster side. The DMA holds the job busy and its writes not done from the
cycle its first start register takes the start (S + 2), so the controller
sees both low from S + 4 and cannot end the job on a stale DMA status.
Because no job ends before S + 6, its discard reaches the DMA in S + 9 at
the earliest, five cycles after its start. The DMA does not rely on that
spacing. A discard that reaches its port in the same cycle as the start of
its job, or later, drops that start on its way through the start registers,
so the job's streams never load after its discard. A start that reaches
the port after the discard belongs to a later job of the same number and
goes on.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A loaded job starts one cycle after the flush of its clusters
     - The units see the flush and then the start in consecutive cycles, as
       the controller issued them. The DMA discards the old job with the
       flush and takes the new start two cycles later
   * - Abort of a job of two or more clusters
     - One flush mask leaves the controller, and every cluster of the run
       and the links between them are flushed in the same cycle, with the
       discard at the DMA
   * - The first fill of a new job while the old job's flush travels
     - Cannot arrive first. The old flush acts at the tiles at least one
       cycle before the new start, the tiles take the new job number one
       cycle after the start, and the DMA loads the first new stream two
       cycles after that
   * - A fill of the ended job after the flush
     - The DMA drops the job's fill entries in the flush cycle and never
       issues more, and the tile drops any fill without its current job
       number, as before
   * - Stream error or sinks done of the flushed job still travelling when
       the next job starts
     - Ignored, because the controller reads them only from S + 6. A stream
       error of the new job stays in the cluster's error register until then
   * - Watchdog
     - The counter sees activity two cycles after it happens. It counts the
       same run of idle cycles, and the job ends within four cycles of the
       limit as before
   * - Completion that waits for AXI traffic
     - The DMA counts the job busy from its start until its discard and
       while any of its reads or sent bursts is outstanding, so the older
       view of the controller can only delay the completion. Read bursts of
       the job granted up to the discard cycle may still reach AR one cycle
       later, and their data is dropped

Urgent doorbell to first read
-----------------------------

The budget below is the path from the write data handshake of UQ_TAIL to
``ARVALID`` of the urgent ring-entry read.

.. list-table::
   :header-rows: 1
   :widths: 8 72 20

   * - Step
     - Stage
     - Cycles
   * - 1
     - UQ_TAIL changes at the edge that completes the register write
     - 1
   * - 2
     - The fetcher sees its read index differ from TAIL, has room, and
       registers the entry read
     - 1
   * - 3
     - The DMA's input slice for urgent entry reads takes the read
     - 1
   * - 4
     - The DMA's urgent command queue takes the read
     - 1
   * - 5
     - A tag is taken and the burst is registered on AR (urgent command
       reads first)
     - 1
   * - 6
     - A read address of either class already presented waits for
       ``ARREADY``
     - memory
   * -
     - Total without step 6
     - 5

Three rules keep the path free of other traffic. The fetcher does not wait
for the loader, so a doorbell that arrives while an earlier urgent job is
loading or waiting for clusters is read at once. Four tags, one for each
fetcher slot, are kept for urgent ring-entry reads, so step 5 finds a tag
even when every other tag is held (see `Tag classes`_). Urgent command reads
go ahead of all other reads at step 5, and ring-entry reads have a port and
a slice apart from descriptor bursts at steps 2 to 4. Other traffic can add
only step 6, since an AXI
address cannot be withdrawn, whichever class or job it belongs to.

The path holds while the fetcher has room, that is while fewer than four
urgent entries are read and not yet taken by the loader. Because the fetcher
never holds more than four entry reads, a kept tag is free for each of them,
so back-to-back doorbells and a doorbell that moves TAIL by several entries
each get the bound. The DMA holds one ring-entry read of each class behind
the slice, and takes the next from the slice in the cycle after the held
read is issued on AR, so the entries of one doorbell are read every second
cycle, and up to two more wait in the slice. Only the first entry counts
against the budget.

A doorbell's first entry read can queue behind up to three urgent entry
reads of earlier doorbells. The DMA takes an entry read into AR only when
the AR register is empty or its address is accepted in that cycle, and the
next entry read arrives from the slice two cycles after the one ahead was
taken. An address that waits w cycles for ``ARREADY`` therefore delays the
next entry read by w - 1 cycles, and in the cycle between two entry reads
the AR register can take a read of another kind, whose whole wait then
counts. With the first doorbell moving TAIL by three and the second two
cycles later (handshake in B), a wait of one cycle on every address is
hidden and the second doorbell's first entry reaches AR in B + 9, but a
wait of three cycles on each gives B + 15, beyond 10 cycles plus one
presented address. The interface bound therefore adds the waits of the
queued entry reads and of one address after each. A second entry register
would remove the idle cycle but not the waits, so the RTL is unchanged.

Fiber DMA
=========

The read engine issues one burst a cycle. A stream's bursts cover its byte
range rounded up to whole beats, in address order, split at 256-byte
boundaries. A tag is taken when the burst's address is issued, and it is
freed when the last beat of the burst has left the reorder buffer. The
reorder buffer holds 64 x 8 beats of 256 bits (512 x 256 in one 1R1W RAM),
so ``RREADY`` never falls and 512 beats cover 400 cycles of latency at one
beat a cycle. Each stream keeps its tags in issue order and delivers beats
in that order. One beat a cycle leaves the buffer, chosen as described under
`Tag classes`_, and round robin over streams whose destination has room
within a class, so one full fill queue blocks no other stream. The RAM is
read in the cycle after a beat is chosen, from registers, and the beat
leaves the buffer with its data in the cycle after that.

A fill is picked in the cycle before its grant. In cycle p the round robin
over the 64 data streams picks a stream whose state asks for a burst, and
the pick is held in a register. In p + 1 the held stream is granted in the
order of `Tag classes`_, and its address, burst and tag count are updated.
The stream is left out of the pick in p + 1, because its state still shows
the granted burst, so one stream is granted at most every second cycle, and
a fill reaches AR one cycle after its stream asks. A normal pick waits in
the register for a normal tag and is granted in the cycle the tag is freed.
A stream asks only while it holds fewer than 16 tags, and an urgent stream
only while its class can take a fill tag. A held pick is dropped when its
stream's job is discarded, and a held urgent pick whose class can no longer
take a tag is picked again.
An urgent stream with a tag replaces a held normal pick, and while it is
not yet picked no normal read is granted, so a freed tag still goes to the
urgent class first. Without the pick, the 64 requests and the round robin
lay on the path into the stream state and the AR register, which missed
even a period of 2,400 ps in synthesis.

The pick register holds zero when it holds no pick, so the held stream is
removed from the requests by a register alone. A stream whose job is being
discarded in cycle p is not picked. The urgent and the normal requests are
arbitrated side by side, each from prefix ORs of six levels, and the class
is chosen from the two grants. Both share one pointer, which moves one past
each new pick. The prefix OR below the grant is that pointer, so it is
taken from the arbiter and not computed again from the grant.

A command read steps the low seven bits of its beat address, the beats
within a 4 KB page. A burst never crosses a 256-byte boundary, so only a
burst that ends on a 4 KB boundary carries into the page number. The carry
is added in the next cycle, and the command's next burst waits that one
cycle. A ring-entry read or a new command is not held by it. A descriptor
of up to 255 beats therefore loses at most one cycle per 16 bursts, against
the eight cycles that each burst's beats take to return.

Each tile has a fill queue of two beats, which sends the four words of a
beat to the tile's fill port, lowest word first, one word a cycle while it
holds a credit (see `Tile ports`_).

Each tag, fill-queue entry and staged write burst carries the number of the
job that issued it. At a job end, in the same cycle as the cluster flush,
the job's tags are marked to discard, leave their streams' order lists, and
its fill-queue entries and staged bursts without an address are dropped.
Its read responses are then received and dropped, and their tags freed. Fill
writes into a tile are dropped unless they carry the tile's current job
number, so no beat of an ended job reaches the next job's regions.

Write bursts are staged whole before their addresses are issued. A burst
runs to the next 256-byte boundary, or ends short only at the end of an
array, once the writer's count is final. The last beat of an array carries
the strobes of the array's end, and its strobed-off bytes are driven as
zero.

Each class picks at most one burst in two cycles, round robin over its
write streams whose writer's count covers the burst's words, whose tile's
drain engine has room, and while the class has a free staging buffer (see
`Write pick`_). The count covers only words already appended to the region,
so every pop finds its word (see `Write drain`_). The burst takes one of its
class's 16 staging buffers of eight beats and joins the queue of its tile's
drain engine.

Each of the 16 tiles has its own drain engine, so streams in different
tiles drain in parallel. An engine queues two bursts and sends pops for its
tile's output regions to the tile's drain port, one a cycle while it holds a
credit, burst after burst without a gap, in the order it took them. The
returning words are assembled into beats in three beat registers, and a pop
that starts a beat is sent only while one of them is free. A beat holds its
register from its first pop until it is written to the staging RAM, about 11
cycles, and the next beat starts four cycles after the one before, so three
registers keep one word a cycle. The staging buffers of both classes are one 256 x 256-bit
1R1W RAM, written one beat a cycle. When several engines have a beat in the
same cycle, urgent engines go first, then round robin. A burst is staged
when its last beat has been written, and it then joins its class's staged
queue. At most one burst is staged a cycle, so the staged queues hold
bursts in the order their staging completed. Bursts of one stream pass one
drain engine in address order, so they are also staged and issued in that
order.

Addresses are issued in the order that *Finback-SpTA interface*,
"Priority", gives: an urgent command write, the head of the urgent staged
queue, a normal command write, the head of the normal staged queue. A class
whose response queue is full is passed over.
An urgent burst is never queued behind normal bursts, because the classes
have their own buffers, staged queues and picks, and urgent engines win the
RAM's write port. It waits only for an address already on AW and for the
limit of two bursts with W beats outstanding.

Each class keeps the bursts that wait for their write responses in a queue
of 64 entries, in address order, and its next address waits while that
queue is full. An entry is taken when the address is issued and freed by the
response, so it is held for the response latency, from the burst's last W
beat to ``BVALID``, plus about 40 cycles to send its W beats behind the
bursts ahead of it and to take the response. At 400 cycles of response
latency, one beat a cycle needs about 56 bursts of eight beats in flight (55
at the memory in the DMA unit test, ``dma_w_bursts_in_flight_normal``). The
64 entries keep W at one beat a cycle up to about 470 cycles, for one class
alone or for both classes sharing W. The classes have their own queues, so
an address never waits for a response of the other class. The only way a
response of one class holds the other's is a write error waiting to be
passed on, as described below.

An entry holds the burst's job and whether it is a command write in
registers. Its beat address (43 bits) goes to the response address RAM, one
128 x 64-bit 1R1W macro that both classes share, at word class x 64 + entry.
The word is written in the cycle after the address is issued, and read only
for an error response, in the cycle the response is taken.

The DMA keeps a count of each job's data bursts waiting for responses, of 8
bits, enough for both queues full. A job's writes are done when its count is
zero and every one of its enabled write streams has its final array count
and has picked all the array's beats, with no burst left in a drain engine
or staging buffer. A stream whose count is not final holds the job open,
however few words it has staged. A response of SLVERR or DECERR to a data
burst is reported in the next cycle with the burst's job and address, the
address straight from the RAM's read data, which holds until the report is
taken. The DMA's error output takes the report in the first cycle in which
it carries no read error, whatever the job's state and whatever the
pending-completion buffers hold, and the report is dropped there if no
running job has its job number. ``BREADY`` is low only while a write error
waits behind a read error, and a read error is reported once per read
burst. Later bursts of the job, already issued, complete normally and leave
the count.

W beats are read from the staging RAM in the order of the addresses, one a
cycle, into a three-entry queue ahead of the W register, and the read of a
burst's last beat frees its buffer. A command write's beat comes from its
own register in its turn.

.. list-table:: Write path, one beat's way from a tile to W
   :header-rows: 1
   :widths: 30 70

   * - Stage
     - Cycles
   * - Pick, buffer and drain engine queue
     - 1, from the stream's burst being ready, more while other streams of
       its class are picked (a class requests in one cycle of two, round
       robin)
   * - Pop on the drain port to word in the engine's response register
     - 5, more while other clients hold the tile (`Tile ports`_)
   * - Beat register to staging RAM
     - 1, more while other engines hold the write port
   * - Last beat written to ``AWVALID``
     - 2, more while the channel or the open-burst limit holds it
   * - Staging RAM read to ``WVALID``
     - 3, the first read in the cycle after the address is chosen, more
       under W backpressure

At a job end, in the same cycle as the cluster flush, the bursts of the
job in drain engines are dropped and their buffers freed. An engine that
held them ignores its tile's responses for four cycles, because a pop
granted before the flush can still answer in the cycle after it, and its
drain credits are whole again from the next cycle (`Tile ports`_). The job's staged bursts without
an address are dropped. Their buffers are freed when their entries reach
the head of the staged queue, so a later burst in the same buffer is never
issued out of its turn. Bursts whose address has been issued are sent
whole, and their responses are counted as before the end.

Every burst of the job is in exactly one of these states at the end, so
each buffer is freed once. A pick of the job in the end cycle takes no
buffer and no engine entry, and the stream stops. A picked burst joins its
engine in the cycle of its pick, so no burst of the job reaches an engine
after the end. A burst counts as staged only if its last beat was written
before the end cycle. When that write falls in the end cycle, the burst
never joins the staged queue and its buffer is freed with the bursts in the
engines. A beat of the job that is granted the RAM's write port in the end
cycle is not written.

The job's completion record waits for the write responses of its sent
bursts, in order per ``AWID``, as it waits for its discarded reads. The
clusters do not wait for them and are free from the cycle after the end.

Write pick
----------

The write pick holds the state of the 32 write streams and chooses, for
each class, the burst that goes to a drain engine and a staging buffer. Its
requests into the two class arbiters are registers, and a grant changes the
stream's state only in the next cycle, from a registered grant. No carry
runs past the low bits of a count or an address in the cycle of a pick or
in the cycle after it, and the high parts are held in chunks that each step
on a registered carry, so no carry runs through more than one chunk in a
cycle. Each stream holds these registers:

.. list-table:: Write stream registers
   :header-rows: 1
   :widths: 30 15 55

   * - Register
     - Bits
     - Content
   * - Active
     - 1
     - Set by the table load of an enabled stream, cleared by the discard
       of its job
   * - Address, low part and four chunks of the high part
     - 3 and 4 x 10
     - Beat address of the next burst. The low part is the beat within
       the 256-byte block
   * - Address carries
     - 4
     - A carry into each chunk not yet taken. The first is set when a burst
       reaches its block boundary
   * - Written count, low part and two chunks of the high part
     - 4 and 2 x 13
     - Beats picked from the array. This is the stream's only count of
       picked beats
   * - Count carries
     - 2
     - A carry into each chunk not yet taken. The first is set when the low
       part wraps
   * - Grant
     - 1
     - The stream was picked in the cycle before
   * - Array size: final flag, total, tail
     - 1, 30 and 5
     - The array's beats, rounded up once the count is final, and its bytes
       in the last beat
   * - Total less two bursts
     - 31
     - The total less 16 beats, its top bit set for a total below 16. It
       resets to -16 and is held at -16 while the total is held at zero
   * - Next burst: beats, words, last, partial
     - 4, 6, 1 and 1
     - The burst worked out from the count and the array size, and whether
       its last beat is strobed short
   * - Request, one per class
     - 2
     - The next burst may be picked in this cycle

The array size is registered from the writer's count (see `Write
drain`_). With b the array's bytes and r = 1 when the count is final and
b mod 32 is not 0, the total is floor(b / 32) + r and the total less two
bursts is floor(b / 32) + r - 16, in 31-bit two's complement. Both adders
take the same operand and the same carry-in r, with addends 0 and -16.
While the total is held at zero, that is while the stream is not active and
in the cycle of a load, the total less two bursts is held at -16, so a
stream without a count never sees a long rest.

Next burst
~~~~~~~~~~

Every cycle, each stream works out its next burst from its registers. The
rest of the array is long when the total less two bursts is not negative and
is at least the written count, which is one 30-bit compare of two registers.
A long rest lets the burst run to its block boundary whatever the low bits
say. Otherwise the rest is below 16 beats, and it equals the low four bits
of the total less the low four bits of the count. The burst takes the rest
or the beats to the block boundary, whichever is fewer. It is ready when it
is not empty and either reaches the boundary or closes a final array, and it
is the array's last when the count is final and the rest does not pass the
boundary. Its word count, beats x 4 or (beats - 1) x 4 + ceil(tail / 8) for a
last beat strobed short, is registered with it.

The request of class c for the next cycle is set when all of these hold in
the current cycle:

* the burst is ready and the stream's cluster runs a job of class c,
* the stream is active, is neither loaded nor discarded in this cycle, and
  its cluster takes no job start in this cycle,
* its tile's drain engine has room and class c has a free staging buffer,
* no request of class c is set, and no request of the stream itself in
  either class,
* the stream's grant register and all its count carries are clear, and no
  address carry enters a chunk whose bits are all ones.

The engine room and the class room are one bit each, and a grant in cycle x
takes an engine slot and a staging buffer that those bits show only from
x + 1. An arbiter grants in every cycle in which it has a request, so the
rule on class c's own requests holds the class out of x + 1 after a grant in
x, and the grant in flight has all of the room reserved to itself. An engine
serves one tile of one cluster, and a cluster runs a job of one class, so
all streams that request one engine are in one class and the same rule
reserves the engine's room. A registered request therefore always finds its
engine's room and its class's buffer, and no later term clears it.

Arbiters and selection
~~~~~~~~~~~~~~~~~~~~~~

Each class has a round-robin arbiter over the 32 requests, with a pointer
held as a mask of the streams at or past it. The arbiter finds the lowest
request among the masked requests and among all requests by a parallel
prefix OR of five levels, and takes the masked result when any masked
request is set. Its pointer moves past every grant, a grant of a discarded
job included. The fields of the picked burst (engine, region, job, address,
beats, words, tail and partial flag) are each an OR over the 32 streams of
the field AND the grant, a tree of five levels, and the last beat's strobes
are decoded from the selected tail. The discard of the job in the cycle of
a pick is compared on every stream ahead of the selection, and the burst is
then picked but not taken, as before.

Grant to next pick
~~~~~~~~~~~~~~~~~~

A pick of stream s in cycle p goes through these cycles:

.. list-table:: Write pick timing from a grant in cycle p
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Step
   * - p
     - The arbiter grants s and the burst leaves the pick. The grant
       register of s is set at the end of p. Class c requested in p, so no
       request of class c is set for p + 1
   * - p + 1
     - The low parts step by the burst's beats: the address low part modulo
       8, with a carry when the burst reaches its boundary, and the count
       low part modulo 16, with a carry when it wraps. The grant register
       holds back the request of s for p + 2
   * - p + 2
     - The first chunk of each high part steps by its registered carry. The
       next burst is worked out from the new low parts and the count's high
       part, which is already right unless the count carry is set. The
       request of s is set for p + 3 unless the count carry is set, the
       address carry enters a chunk of all ones, or another stream of class
       c requests in p + 2
   * - p + 3
     - Earliest next pick of s without a count carry. The address chunk
       stepped at the end of p + 2, so the picked address is whole
   * - p + 4
     - Earliest next pick of s after a count carry

A stream is therefore picked at most once in three cycles, and once in four
after every 16 beats. A chunk of all ones passes its carry to the next
chunk, which steps a cycle later, and the stream waits one cycle more for
it. That happens once in 1,024 blocks of the address and once in 8,192
wraps of the count. The first pick on a new count is unchanged, in g + 4
for a word granted in g (see `Write drain`_). The table load of a stream
writes its address, clears its count, carries and grant register, and
overrides a step in flight, and the stream then requests nothing until its
first count arrives.

While the grant register or a carry is set, the stream's written count is
below its picked beats, so a stream can hold its job open for up to three
cycles after its last pick. The picked burst holds a staging buffer from
the end of p and holds the job open for far longer.

The W rates hold with these margins:

* W takes one beat a cycle, one 8-beat burst in 8 cycles. A class picks at
  most one burst in 2 cycles, 4 beats a cycle, and both classes 8.
* A stream can supply 16 beats every 7 cycles, over 2 beats a cycle, and its
  tile's drain engine takes one word a cycle, a quarter beat. The stream
  never holds back its engine.
* An engine holds two bursts, and the one behind the head takes 32 cycles
  to pop. A slot freed in cycle x is seen by the request register at the end
  of x, and with k streams of the class asking, round robin grants the
  engine's stream within 2 (k - 1) + 1 cycles. The W rate tests have at most
  eight streams in a class, so 15 cycles, and the engine never runs dry for
  the pick.
* At 100 and 400 cycles of response latency the bursts in flight are bound
  by each class's response queue of 64 entries (see `Fiber DMA`_), which the
  pick does not touch. The pick still has to supply one burst in 8 cycles,
  as above, for one class alone or for both.
* The urgent class has its own requests, rule and arbiter, so a normal pick
  never delays an urgent one, and the urgent wait of the DMA unit test
  (``dma_urgent_aw_wait`` less ``dma_urgent_aw_wait_alone``, at most 18)
  keeps its pick latency on both sides.

Stream tables
-------------

The DMA keeps the stream tables of every running job in the state of its
read request, gather and write pick units, one entry for each of the 64
read streams and 32 write streams. A read stream entry holds the next burst's
address, its length, the beats behind it and the destination. A gather
stream adds its row length, and a write stream entry holds its enable bit,
the address, the source tile and region, and the writer and array it names.
The element size is not part of the entry. It comes with the writer's array
count (see `Write drain`_), together with the element count and final flag,
and the write pick turns these into words and the strobes of the last beat.
These entries are loaded once, at job start, from the active configuration
of each cluster of the job. The gather source and stride stay with the
cluster's gather front end.

Each cluster has a table port to the DMA that leaves its table register and
meets the DMA's input register. One entry is copied a cycle in index order,
read stream s together with write stream s for s below 8, so a copy takes 16
cycles. For a start that reaches the clusters in cycle T (C + 2 in `Unit
boundaries`_) the steps are:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Step
   * - T
     - The active configuration takes the shadow, and the cluster's copy
       counter is set to entry 0
   * - T + 2 + s
     - The cluster's table register holds entry s, taken from the active
       configuration
   * - T + 3 + s
     - The DMA's input register holds entry s, and the entry is loaded into
       the units at the end of the cycle if the cluster runs a job that is
       not discarded in that cycle. The stream can be granted from the next
       cycle

.. list-table:: Table port, one per cluster
   :header-rows: 1
   :widths: 24 12 64

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - An entry is on the port
   * - ``index``
     - 4
     - Stream number s within the cluster
   * - ``rd``
     - 103
     - Kind, destination, address, length and row bytes of read stream s
   * - ``wr_valid``
     - 1
     - Write stream s is on the port (s below 8)
   * - ``wr``
     - 58
     - Write stream s as configured: enable (1), source tile and region
       (5), writer (2), array (2) and address (48)

A stream takes part in the job from the cycle after its entry is loaded, and
the job runs while the rest of its tables are copied. A write stream loaded
at the end of L takes its first count into its array size at the end of
L + 1, so it is picked in L + 3 at the earliest (see `Write pick`_). A gather row for a
read stream not yet loaded waits in the DMA's gather input until the stream
loads, at the end of C + 20 at the latest. The DMA counts the job busy and
its writes not done from the start until the last entry of every cluster of
the job is loaded or the job is discarded, so the job cannot end before its
write streams are known, and a job aborted in the middle of its copy
completes as soon as its discarded reads and sent bursts are answered.

An end or abort in the middle of a copy flushes the cluster in the same
cycle as the DMA discards the job. The flush stops the copy and clears the
table register, and the entry in the DMA's input register in that cycle is
dropped with the discard. Streams already loaded are cleared by the discard
like any other stream of the job. The DMA drops every entry that arrives
for a cluster without a running job, which also covers a start that the
discard overtook on its way into the DMA. A job that starts on the cluster
after the flush copies its tables again from entry 0. Its first entry
reaches the DMA at least three cycles after the last entry of the old copy,
and the DMA marks the cluster running one cycle before that first entry, so
no entry of the old job is loaded for the new one.

The clusters of a multi-cluster job start in one cycle and copy their tables
over their own ports in parallel, so every cluster of the run is loaded in
the same cycle, C + 20 at the latest. The ports do not arbitrate between
clusters or classes, so an urgent job's copy never waits for a normal job's.
The urgent doorbell's first read is a command read that uses no table (see
`Urgent doorbell to first read`_), and a job's first fill can be picked
from C + 6 and granted from C + 7 (see `Fiber DMA`_).

The entries are registers and not a RAM because the read request arbiters
compare and select all 64 read streams every cycle, to grant one burst a
cycle, and the write pick compares all 32 write streams every cycle for
each class. A RAM read a cycle would add a cycle to every grant.

Gather streams
--------------

A gather stream turns a stream of references into row reads. Each cluster
has two DMA gather inputs (crossbar destinations 38 and 39), and a GATHER
read stream names one of them as its source and one GATHER region as its
destination. The gather front end of the input sits in the cluster, after
the crossbar destination stage, and does three things in order. It
multiplies the reference by the stride in a three-stage pipeline and checks
that the row lies inside the stream's length, reporting SERR_REGION for
the read streams unit otherwise. It reserves the row's lines in the region,
waiting while the region's free lines are fewer than the row's. It then
hands the row (read stream number and start address) to the DMA through a
registered request port. EMPTY references and stops are dropped there, and
done marks the gather input done for the gather sink.

The region's free count starts at the region's size when the job starts.
A row is reserved when the count holds the row's lines, at most one row a
cycle, and the count falls in that cycle, before the row waits for the
request port. A free from the GATHER scanner raises it by a row. When both
happen in one cycle, the count becomes count - row + row, and the check in
that cycle is made against the count before either. So every row issued
has room in the region, and the DMA never waits on the tile for room beyond
its fill queue.

In the DMA a gather row is a short fill: its bursts cover the row's bytes
from its start address, split at 256-byte boundaries, and take tags under
the stream's cap of 16 and the class's limits, like any fill. The next row
of the stream is taken once the last burst of the current row is granted.
Beats pass the reorder buffer in issue order per stream and are appended
to the region through the tile's fill queue, where the region's write
pointer wraps from its last line to its first. Tags, fill-queue entries and
the request port all carry or follow the job number, so an end or abort
drops a gather like any other read, and the cluster flush clears the front
end, its reserved count and the region's pointers.

A 512-column BF16 row is 32 beats and feeds 512 multiply cycles, so one
gather stream needs about 0.06 beats a cycle. A row is reserved only after
an older row is freed, and it lands about T = 427 cycles later at 400 cycles
of memory latency (the front end, the DMA and the fill add about 27). A
scanner that takes R cycles a row therefore runs at full rate when its
region holds ceil(T / R) + 1 rows or more.

.. list-table:: Gather region for full rate at 400 cycles of latency, BF16 rows
   :header-rows: 1
   :widths: 25 25 25 25

   * - Row (N values)
     - Cycles a row
     - Rows
     - Lines
   * - 64
     - 65
     - 8
     - 32
   * - 128
     - 129
     - 5
     - 40
   * - 512
     - 513
     - 2
     - 64
   * - 32
     - 33
     - 14
     - 28

The lead of a stream, the rows requested ahead of the row that its scanner
reads, must be at least ceil(T / R) for full rate, 13 at R = 33. Four
things bound it, and the smallest of them holds. The region holds the row
being read and the rows ahead of it. The stream's cap of 16 tags allows 16
rows in flight while each row is one burst, which covers a round trip of
16R cycles (528 at R = 33). The front end gets a reference only when the fork delivers it to
every branch, so each other branch must hold the tokens from the one its
consumer takes next to the newest reference, stops included. A GATHER
scanner's own branch holds 20 tokens: the destination stage (2), the input
FIFO (4), the decode and multiply registers (4), the task queue (4), the fiber
register (1), the emit queue (4) and the row being read.

The shortest branch of each mapping holds 18 tokens, a destination stage and
a FIFO of 16. In SpMM it is repeater 0's reference input, which drops a
reference once the row's coordinates have passed the repeater. In SDDMM it is
input b of value unit 1 and input 0 of writer 1, which drop a mask token only
when the pair's sum has left reducer 0 (value unit 1) or its product has left
value unit 1 (writer 1). That happens about 20 and 28 cycles after the row's
last value leaves the scanner, so when the scanner starts a row both inputs
still hold the previous pair's token. Each mask row also puts an S0 into
them. A lead of L rows therefore needs L + 2 mask values and the S0s between
them to fit in 18 entries. In SpMM the repeater input allows 17 rows ahead,
less the stops among them, against the 7 that rows of 64 values need.

.. list-table:: Bounds on the lead in gathered SDDMM, rows of 32 BF16 values (R = 33)
   :header-rows: 1
   :widths: 30 46 24

   * - Bound
     - Rule
     - Rows ahead
   * - Region of 33 lines (the default)
     - Rows that fit, less the row being read
     - 15
   * - Tags of the stream
     - 16 rows in flight, one burst each
     - 16 in flight
   * - Scanner 2 or 3 branch
     - 20 tokens: the row being read, the rows ahead and the stops between
       them
     - 16 (8 nonzeros a mask row)
   * - Value unit 1 b, writer 1 input 0
     - 18 tokens: L + 2 mask values and the S0s between them
     - 14 (8 nonzeros a mask row), 13 (5), 12 (4)

With n nonzeros in every mask row, 15 consecutive mask values have up to
ceil(14 / n) S0s between them, so at R = 33 mask rows of five or more
nonzeros leave room for the lead of 13, and rows of four can need 19 entries.
Rows of R = 61 or more (a lead of 7) run at full rate with any mask, because
nine values and the eight S0s between them fit. The mask inputs never allow
more than 16 rows ahead, so rows of fewer than 27 cycles (K = 16 among them)
run below the full rate with any mask. At K = 32 and mask rows of five or
more nonzeros, gathered SDDMM therefore runs at K / (K + 1) less the start
and end of the job, and it stays below the rate at K = 64 because that
bound is lower.

Tag classes
-----------

The 64 read tags form one pool, and which tag numbers serve which class is
not fixed. A burst is granted only while a tag is free, its kind of request
is within its limits below, and, for a fill, its data stream holds fewer than
16 tags. The command streams have no such cap, because the front end's
credit of 128 beats and its four fetcher slots bound their reads to 21.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Request
     - Granted while
   * - Urgent ring-entry read
     - The urgent class holds fewer than 56 tags
   * - Urgent descriptor read or fill
     - The urgent class holds fewer than 56 tags and its reads other than
       ring entries fewer than 52, and after the grant four tags stay free
       or held by urgent ring-entry reads
   * - Normal command read or fill
     - The normal class holds fewer than 56 tags, and after the grant four
       tags stay free or held by urgent ring-entry reads

Each class can therefore hold 56 tags, eight always stay for the other
class, and four tags are kept for urgent ring-entry reads. When both classes
have a request in the same cycle, the urgent one is granted, in the order
urgent command read, urgent fill, normal command read, normal fill. So each
freed tag goes to the urgent class first, and an urgent job takes freed
tags until it holds what its streams can use or reaches its cap. An urgent
job keeps up to 52 bursts (416 beats) in flight, enough for one beat a cycle
at 400 cycles of latency.

Within the normal class a command read does not always win. When a normal
command read and a normal fill both wait and the previous normal grant went
to a command read, the fill is granted. A run of descriptor bursts therefore
takes at most every second normal grant, and a normal data stream is never
starved by the loader.

The urgent descriptor rate depends on the tags that the normal class holds.
A steady one write a cycle needs 13 descriptor bursts in flight at 400
cycles of latency. While the normal class holds 56 tags and none of them
frees, urgent reads other than ring entries get only four tags, and a
256-entry descriptor loads at about 0.4 writes a cycle. The rate of one
write a cycle holds once 13 tags are free to the urgent class. That happens
about one round trip later, as normal tags free, because each freed tag goes
to the urgent class first.

A beat leaves the reorder buffer from an urgent stream first. The exception
is a run of 15 urgent beats that left while a normal beat was ready to go:
then the next beat is a normal one. Without it, an urgent class holding 55
tags can take the whole read bandwidth for as long as its jobs last, and no
normal tag frees. The share costs an urgent job at most one beat in 16, and
only while it takes more than 15/16 of a beat a cycle.

Bandwidth condition
-------------------

A tile takes one word a cycle, a quarter of a beat. Full AXI read bandwidth
(one beat a cycle) therefore needs fills into four or more tiles at once,
each with its port not taken by other clients, streams long enough for
eight-beat bursts, and memory latency of at most 512 cycles. The bandwidth
figure is measured under that condition. Writes reach one beat a cycle on
W under the same rule: four or more tiles with finished bursts, each
drained by its own engine at one word a cycle. One stream alone drains at
one word a cycle, a quarter of W.

Cluster
=======

Crossbar
--------

Each destination has a stage of two entries and registered ready toward
the sources. A token valid at a source register in cycle t is valid at its
destination in cycle t + 1 when the stage has room, at one token a cycle, so
an intra-cluster hop takes exactly one cycle. A fork keeps an accepted bit
per branch, the source's ready rises only in the cycle in which the last
branch takes the token, and no branch gets it twice. An unrouted source is
held not ready.

Configuration
-------------

The shadow copy takes one configuration write a cycle and is reset to the
idle image in one cycle at the start of each load, so nothing of an earlier
job survives. A start copies shadow to active in one cycle in all clusters
of the job. A flush resets the active copy, each unit, FIFO, crossbar
stage, tile client, region pointer, ring stop and ring link of the job's
clusters in one cycle, and leaves the shadow copy and its check alone.
The cycles of this section count from the cycle in which a write, clear,
start or flush reaches the units, two cycles after the command processor
issued it (see `Unit boundaries`_).

The address of each write is checked as it arrives (code 1). The other
checks of *Finback-SpTA interface*, "Configuration checks", are made by a
walk of 40 steps that restarts in the cycle after every write or clear.
At step k each item class below is checked on item k, where it has one,
with a few comparators each, against the shadow copy as it stands. An item
whose region is named by one of its own fields has that region fetched
into a register at step k and is checked at step k + 1, so no path runs
through two lookups in one cycle.

Findings are kept in groups, one for each ordered list of the table in
*Finback-SpTA interface*, "Check findings". A row is one list, except that
a row whose unit column names several units with "then" has one list for
each (the scanners, writers and reducers of code 11 form three groups, and
its two read stream entries two more). Groups rank by code and then by
their place in the table. Each group keeps one failing item in a register of a valid bit, the
item's index and a case number. Within a group the walk meets the items in
the order of the table, so the first failing item is kept and later ones
are dropped. The exception is the region pairs of code 3, which are walked
for all four tiles at once. Their record keeps the lowest failing tile of
the step and is replaced at a later step only by a lower tile, so it holds
the lowest tile and, within it, the first pair.

A write or clear in cycle W starts step 0 in cycle W + 1, and step k runs
in cycle W + 1 + k. Step 40 chooses the finding of the lowest group with a
record and registers it, so the finding is visible in cycle W + 42, the
time that the interface gives. Until then the cluster reports none. The
choice is made for codes 2 to 13 and for codes 15 to 20 side by side,
because the ring checks' finding (code 14) ranks between them and comes
from outside the walk. The case number of code 17 holds the lowest write
stream that names the same array.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 34

   * - Items
     - Steps
     - Codes
     - Summary kept across steps
   * - Crossbar destination d. Gather inputs 38 and 39 are compared with
       the gather source of all 16 read streams
     - d, 0 to 39
     - 4, 6, 10
     -
   * - Crossbar source s, compared with all 40 selects
     - s, 0 to 31
     - 5
     - Eject sources 24 to 31 routed, for the ring checks
   * - Region r of tile t, compared with the destination of all 16 read
       streams, the VAL location of all four scanners and the location of
       each array that an enabled writer uses
     - 8t + r
     - 2, 10, 11, 12, 18
     -
   * - Region pair (a, b) of all four tiles, from two counters
     - 0 to 27
     - 3
     -
   * - Read stream s (region fetched a step ahead), compared with the
       lower read streams
     - s + 1, 1 to 16
     - 7, 8, 10, 11
     - For each scanner, whether a GATHER stream into its VAL region has
       another row or reference source
   * - Write stream s (region, and the location of the array it names and
       whether its writer's CTRL uses it, fetched a step ahead), compared
       with the lower write streams
     - s + 1, 1 to 8
     - 9, 11, 16, 17
     -
   * - Array a of writer w (region fetched a step ahead), compared with
       all eight write streams
     - 4w + a + 1
     - 12, 19
     -
   * - Writer w, reducer u, merge-accumulator
     - w, u, 0
     - 11, 13, 20
     -
   * - Scanner u and its three arrays (regions fetched a step ahead)
     - 17 + u
     - 10, 11, 15, 20
     -

The gather checks that pair two classes of items compare the copy
directly, as the table shows. A GATHER region is filled if a GATHER read
stream names it as its destination and read if an enabled GATHER scanner
has its VAL array there, and a gather input is read if a GATHER read stream
names it as its gather source. These checks therefore do not depend on the
step at which the other item is walked. A GATHER region at step 2 that
read stream 9 fills and scanner 2 reads passes, although both are walked
later.

The sums of region ends, lengths and rows are formed from one item a
step, so no path runs from the whole copy into the findings. Because a
write restarts the walk, a finding never mixes two versions of the copy.
The ring checks of code 14 compare the lane modes of a cluster with
those of its neighbours continuously and take the routed eject sources
from the walk, so they too are final 42 cycles after the cluster's last
write or clear and three cycles after a neighbour's, counted where the
write reaches the shadow copy.

Level-buffer tile
-----------------

A tile is one 4096 x 64 single-port SRAM with a table of eight regions
(base, size, fill or producer pointer, consumer pointer). Bases and sizes
are counted in lines of four words (32 bytes). Nine clients share the port:
four scanners, two writers, the merge-accumulator, the DMA fill and the DMA
drain. The fill and drain clients are the heads of two queues in the tile,
which the DMA loads through its ports (`Tile ports`_). A round-robin
arbiter grants one eligible request a cycle, and read data returns three
cycles after the grant, in order per client.

A read of an input region is eligible only below the region's fill pointer,
so a job starts while its inputs load. A GATHER region is circular: the
DMA fill appends at its write pointer, a read is eligible only for a word
that has been filled and not yet freed, and a POP request from the GATHER
scanner frees the oldest words of the region (its offset field carries the
row's word count minus one) and returns no data. The offset of a read or POP
in a GATHER region counts words from the oldest word not yet freed, and the
tile adds its read pointer and wraps at the region's end. The scanner
therefore reads every row from offset 0 and needs no copy of the region's
size. A POP waits until every word it frees has been filled, the padding of
the row's last line included. The region keeps a count of words filled and
not yet freed, which tells a full region from an empty one. The region's
free events, one for each POP in the cycle after its grant, go to its gather
front end, which counts its room.

An output region is circular: a writer's append is eligible only while the
region has room, and a drain pop only while it holds a word. A SPILL region
belongs to the merge-accumulator, which reads and writes it at any offset
inside the region. Its pointers are not used.

Each tile compares the job number of a fill with its own registered copy of
the cluster's job number, which takes a new job one cycle after the start
reaches the cluster's units. No fill of the new job can arrive sooner,
because the DMA takes the start in that same cycle, loads the job's first
stream two cycles later and a fill waits for its read data.

Tile ports
----------

The DMA sits apart from the clusters, so each tile reaches it through ports
that follow the block's boundary rule: every signal leaves a register on one
side and meets a register on the other, with at most an AND or a
multiplexer select between them. No arbiter, adder, priority pick or wide
compare lies between a port and the first register on either side. The
DMA therefore does not request the tile arbiter itself. It loads the tile's
fill and drain queues against credits, and the arbiter sees the head of a
local queue.

.. list-table:: Ports of one tile
   :header-rows: 1
   :widths: 20 14 66

   * - Port
     - Direction
     - Contents
   * - Fill
     - DMA to tile
     - Valid, region, 64-bit word, job number
   * - Fill credit
     - Tile to DMA
     - One pulse for each fill word granted
   * - Drain
     - DMA to tile
     - Valid, region, job number of one pop
   * - Drain credit
     - Tile to DMA
     - One pulse for each pop granted
   * - Drain response
     - Tile to DMA
     - Valid and the popped word

.. list-table:: Queues and credits of one tile
   :header-rows: 1
   :widths: 52 24 24

   * - Item
     - Fill
     - Drain
   * - Entries of the tile queue
     - 4 words
     - 4 pops
   * - Credits held by the DMA at reset and after a flush
     - 4
     - 4
   * - Port to grant, tile free
     - 1 cycle
     - 1 cycle
   * - Credit round trip
     - 4 cycles
     - 4 cycles

The DMA sends a word or pop only while it holds a credit, and spends the
credit as it loads its port register. A word on the fill port in cycle t is
written into the tile queue at the end of t and can be granted as the
queue's head in t + 1. The grant sets the tile's credit register, so the
credit is on its port in t + 2 and counted by the DMA at the end of that
cycle, and the DMA can send on it again in t + 3, so that the word sent is on
the port in t + 4. Four credits therefore keep one word a cycle flowing, and
each queue has as many entries as the DMA has credits, so a word or pop
never finds its queue full. The drain port behaves the same way with pops.
The counter takes a returned credit as the select between its count and the
count plus one, both formed from its own register.

A pop granted in cycle g has its word in the tile's drain response register
in g + 3, as for every client, and in the drain engine's response register
in g + 4. A pop on the drain port in cycle t therefore returns its word to
the engine in t + 5 at the earliest. Each entry of both queues carries its
job number. A fill word at the head whose job number differs from the
tile's copy is granted and dropped, as described under `Level-buffer
tile`_, and returns its credit like any other.

At a job end the cluster flush empties both queues of each tile of the
job's clusters, holds back the grant of that cycle and clears the tile's
credit registers. A word or pop on a port in that cycle is dropped, so no
queued fill of the job writes the tile. In the same cycle the DMA empties
the fill queues and fill port registers of those tiles, sets their fill
credits to 4 and ignores a credit that arrives in that cycle. A drain engine
that holds bursts of the job clears its port register and sets its drain
credits to 4 in the same cycle. An engine without bursts of the job already
holds its four credits, because a burst leaves the engine only after its
last word, and every credit returns before the word of its pop. From the
next cycle every tile queue of the job's clusters is empty, no word, pop or
credit of the job is on a port, and every count is at 4, whatever was in
flight. A pop granted three cycles before the end still answers on the drain
response port in the end cycle, and the engine ignores it (see `Fiber
DMA`_). Both sides act in the same cycle, C + 2 in the table of `Unit
boundaries`_, because the cluster flush and the DMA's end of the job leave
the same register of the command processor and pass pipelines of equal
length. The flush passes the cluster's input register and the tile's own
copy, and the discard passes the DMA's two discard registers, from which the
fill queues, port registers, credit counters and drain engines take it. A
register added on one path alone would put the credit counts out of step.

The gather request port (see `Gather streams`_) already meets the rule.
Valid and the row leave the front end's request register, ready leaves the
DMA's register of that input, and a row passes when valid and ready are
both high, into the DMA's input register and out of the front end's
register.

Scanner rate
------------

The scanner's rate target applies to compressed fibers of 16 or more
coordinates while a second reader streams from its coordinate tile. The
output takes one cycle per token, the S0 included, so a fiber of 16 needs at
least 17 cycles. With two clients requesting continuously, each is granted
at least every second cycle, so a fiber of 16 coordinates (eight words) gets
its words in 16 cycles if the scanner needs no more than 8.9 port accesses
on that tile per fiber. Only words that a fiber needs are read, never past
the array's end, and a word equal to the last one read for the same array is
not read again. The rate is measured at these two placements:

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Placement
     - Accesses on the contended tile per fiber of 16
     - Rate
   * - Consecutive references, segments and coordinates in one tile
     - 8 coordinate words + 0.5 segment word
     - 0.94
   * - Random references, segments in another tile
     - 8.5 coordinate words (unaligned start)
     - 0.94

In both, the DMA fill of the tile has finished, no writer uses the tile, and
the next segment pair is fetched while the current fiber streams. Random
references with segments in the coordinate tile need 1.5 segment words per
fiber and reach only about 0.8.

Longer fibers need fewer accesses per coordinate, so the rate rises with the
length toward one coordinate a cycle, which a fiber of 1,000 coordinates (500
words at one access in two cycles) just allows. A CMP_VALUE scanner runs at
the same rate when its values lie in a tile that no other reader streams
from. Values in the coordinate tile would add a quarter of a word per
coordinate (16-bit values) on the contended port, which bounds the rate at
two thirds of a coordinate a cycle.

In GATHER mode the scanner emits one token a cycle while its rows are in the
region, so a row of DIM values takes DIM + 1 cycles with its S0. Each row
takes one tile access for its POP beyond its words. Beside a second reader
that streams continuously, a row of 32-bit values therefore loses about one
cycle, because its words alone use the scanner's half of the port.

Ring
----

The four clusters are joined by a bidirectional ring of eight lanes. Lanes 0
to 3 run up, from cluster c to cluster c + 1, and lanes 4 to 7 run down, from
cluster c to cluster c - 1. The ring closes: the up lanes of cluster 3 arrive
at cluster 0 and the down lanes of cluster 0 arrive at cluster 3. Each lane
is its own elastic path, and no two streams ever share a lane segment, so a
stalled stream holds no other stream.

.. code-block:: text

   crossbar dst 30+l        link (2 stages)           stop register    crossbar src 24+l
   cluster c      ---->  [stage 1] -> [stage 2]  ---->  [arrival]  ---->  cluster c+1
   (INJECT at c)                                                          (EJECT at c+1)
                                                             |
                                                             +----> link to c+2 (PASS at c+1)

The stop of each cluster has one arrival register per lane, which takes the
tokens that the incoming link of that lane delivers. The lane's mode at the
stop decides where the lane goes:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Mode
     - Behavior at the stop
   * - OFF
     - The lane is unused. The stop takes nothing from the incoming link and
       sends nothing on the outgoing link
   * - PASS
     - The arrival register feeds the outgoing link of the same lane
   * - EJECT
     - The arrival register is crossbar source 24 + l. The outgoing link is
       unused
   * - INJECT
     - Crossbar destination 30 + l feeds the outgoing link. The stop takes
       nothing from the incoming link

The arrival register, each link stage and the crossbar destination stage
hold two tokens each, and each has registered ready toward its sender, so a
lane moves one token a cycle without bubbles under any pattern of
backpressure. A link is two such stages and adds two cycles. The stop adds
one. A token that is valid at crossbar destination 30 + l of cluster c
(the destination stage's output) in cycle t is therefore valid at crossbar
source 24 + l of the neighbour in cycle t + 3, and after h hops in cycle
t + 3h, when nothing ahead of it holds it. Counted from a unit output
register to a unit input in another cluster h hops away, a token takes
3h + 2 cycles.

A lane holds six tokens per hop (link and arrival register) plus the two of
the injecting destination stage. A lane whose ejecting crossbar source
stalls fills back to the injecting destination and then to the source unit,
and lanes that carry other streams keep moving.

Multi-cluster jobs
------------------

A job of n clusters holds a run of n consecutive clusters, base to
base + n - 1, which never wraps from cluster 3 to cluster 0. Its descriptor
entries name logical clusters, and logical cluster c is loaded into the
shadow copy of physical cluster base + c. The shadow copies of the run are
cleared in the same cycle, the job starts in the same cycle in all of them,
and it ends, normally or not, with a flush of all of them in one cycle.

A link lies inside the run when both its clusters belong to the run. A
job may send and receive only on links inside its run, and the
configuration checks reject any other use (see *Finback-SpTA interface*,
section "Ring stop"). As a consequence a one-cluster job leaves every lane
OFF, and only a four-cluster job can use the links between clusters 3 and 0.
For that job the ring is a full circle. A lane that is PASS at all four
stops carries nothing and is accepted.

A flush of a cluster empties its stop, sets its lane modes to OFF, and
empties the links that arrive at or leave that cluster. All links that a job
uses lie inside its run and are flushed with it. A link between clusters of
two different jobs carries no token, so emptying it touches neither job, and
the stops and links of other jobs keep their tokens and keep moving.

The ring checks compare the shadow copies of neighbouring clusters. Like a
cluster's own checks they are final 42 cycles after its last write or
clear, and three cycles after a write to a neighbour's lanes (see
`Configuration`_).

Bitvector levels
================

A bitvector level stores each fiber as a mask of W = ceil(DIM / 64) words
with one bit per coordinate, beside the segment array of a compressed level
(*Finback-SpTA interface*, "Bitvector level"). Two scanner modes read it and
the ``mask`` bit of a writer stores it. Their streams are ordinary
coordinate, reference and value streams, so the crossbar, the ring and the
other primitives are unchanged. The mask array takes the coordinate array's
place in the tile, in memory and in the DMA streams, and because it is
counted in 32-bit entries, two a word, the DMA's byte counts, strobes and the
region-size check of the configuration apply to it unchanged. The
configuration check accepts the new modes with their arrays placed as codes
12 and 15 require and DIM from 1 to 65,536, and rejects any other DIM with
code 20.

Scanning a mask
---------------

In BITVECTOR and BV_VALUE modes the scanner treats input tokens, root modes
and the end of a job as in COMPRESSED mode. For a DATA
reference r it takes the segment pair, whose difference n is the fiber's
number of set bits, and emits the fiber in these stages:

#. **Segment pair.** The pair is fetched while the previous fiber streams,
   as in COMPRESSED mode. A fiber with n of 0, or whose pair does not
   increase, is a bare S0 and reads no mask word.
#. **Fiber base.** r x W is formed in the two pipeline stages of the dense
   modes' product, from a W taken from DIM at the start of the job.
#. **Word reads.** The mask words are read from r x W upward into the word
   buffer of the CRD array. Reads run ahead of the emit stage up to the
   line's room, as in COMPRESSED mode, but never past the fiber's last word
   r x W + W - 1 and never past the end of the region. Once the read of a
   fiber's last word is issued, the read stage moves on to the next
   fiber's base, whose r x W comes from the pair fetched ahead, so a fiber
   boundary costs no emit cycle beyond its S0.
#. **Emit.** A 64-bit find-first-set over the head word, with the bits
   already emitted cleared, gives bit i. The scanner emits coordinate 64w +
   i, for word w of the fiber, and on output 1 the reference seg[r] + k,
   where k counts the bits emitted so far in the fiber (BITVECTOR), or the
   value at that position read from the VAL array as in CMP_VALUE mode
   (BV_VALUE). One set bit leaves a cycle, and a word without a set bit
   left is popped. A word without set bits takes one cycle.
#. **Fiber end.** When k reaches n the scanner emits S0 and drops the words
   of the fiber still buffered or in flight, one a cycle.

Set bits past the n-th are never examined. A mask that holds more set bits
than its segment pair gives is therefore not an error: the fiber carries its
n lowest coordinates, and the job can end with STATUS_OK. The scanner
reports SERR_REGION in place of the next token when the emit stage has
consumed word W - 1 of the fiber and fewer than n bits have been emitted,
or when it reaches a set bit at or above DIM before k reaches n. The count
is taken after the bits of word W - 1 have left, so a fiber whose n-th bit
lies in word W - 1 is not an error. It also reports SERR_REGION when a word that the
emit stage still needs lies at or past the end of its region or of the
tile, but not for a word beyond the fiber's last set bit that a read ahead
could not fetch.

Writing a mask
--------------

With ``mask`` set, a writer in WRITE_CRD or WRITE_CRD_VAL mode takes W from
its DIM register and holds the mask word of the current fiber in a register,
with its index w in the fiber. A coordinate c at or above DIM is
SERR_REGION, and one not above its predecessor in the fiber is SERR_ORDER,
as in the other modes. A valid coordinate is placed as follows:

* While c falls in word w (c / 64 equals w), its bit is set, one coordinate
  a cycle.
* When c lies in a later word, word w is appended, a zero word is appended
  for each word skipped, one a cycle, and the bit of c is set in its word.
* At S0, word w is appended and zero words follow up to the fiber's word
  W - 1, so every fiber takes exactly W words and a fiber without
  coordinates takes W zero words. The index returns to 0.

Stops above S0 and done append no mask word. In a well-formed stream they
follow an S0, so no partly filled mask word remains at done. A stop above S0
or a done that follows a coordinate of a fiber not yet closed by S0 is
SERR_STOP, because that fiber would have no segment entry. The segment array gets the running coordinate count after
every S0, and the value array one value per coordinate, as in the
compressed modes. A mask word whose two entries would take the array's
element count above CRD_CAP is SERR_OVERFLOW. The reported count of the mask
array grows by two with each word appended, by the rule of the other
arrays, so the summary holds 2 x W entries for every fiber written.

Rates
-----

The scanner's targets are measured in the scanner's unit test with the fill
of every tile finished, a second reader streaming on the tile of the mask
array, the segment array in another tile, and for BV_VALUE the value array in
a third tile. No writer or drain uses those tiles. The writer's targets are
measured in the same unit test with no other client on the writer's tile,
and words are counted as mask words read or appended.

.. list-table::
   :header-rows: 1
   :widths: 40 18 42

   * - Case
     - Target
     - Bound
   * - Scanner, fibers of 16 or more set bits with two or more in every
       word, DIM 512 and 4,096
     - 0.9 coordinates a cycle
     - Port, n / (n + 1)
   * - Scanner, fibers whose words hold one set bit or none, with the last
       set bit in the fiber's last word
     - 0.45 words read a cycle
     - Port, 0.5
   * - Scanner alone, an all-ones fiber of DIM 4,096
     - 1 token a cycle (4,096 coordinates and the S0 in 4,097 cycles)
     - Emit stage
   * - Writer, coordinates in the current word
     - 1 coordinate a cycle
     - Input
   * - Writer, zero words, the first 32 words of a level before the drain
       takes a burst
     - 1 word a cycle
     - Tile port
   * - Writer, zero words, region draining
     - 1 mask word every two cycles
     - Tile port, writer and drain

The tile port grants each of two busy clients at least every second cycle.
A fiber of n set bits with two or more in each of its W words needs at most
n / 2 words, which the port delivers within n cycles, while the fiber's
tokens take n + 1 cycles with its S0. The port therefore keeps up, and n /
(n + 1) is 0.94 for n = 16, which leaves the target a margin for the start
of each fiber. A word with one set bit or none takes one cycle to emit, so
such fibers are bound by the port's share at 0.5 words a cycle. Words past
a fiber's last set bit cost grants too when a read ahead has fetched them,
which is why that row takes fibers whose last set bit lies in their last
word. From the fiber's n-th coordinate such words leave the word buffer one
a cycle, and the next fiber's first word waits behind them, so a fiber that
ends early can cost emit cycles as well. A reference repeated at W = 1 reads
its word again. No target covers either case. The segment array is kept in
another tile because a segment word read through the same port costs half a
grant for every four words, which gives
4 words in 9 cycles (0.44). For the same reason a BV_VALUE scanner with
16-bit values in its mask tile gets 8 mask words and 4 value words in 24
cycles for a fiber of 16, about 0.67 coordinates a cycle. The reads that run
ahead within the fiber keep words in flight through the tile's three-cycle
read latency, which a scanner that read only up to the word of its last set
bit would wait out for every word.

A writer appends a mask word in one tile access, and the drain of its
region reads each word once more through the same single-port tile. The
drain starts once a burst of 32 words is counted, so only the first 32 words
of a level are appended at one a cycle. From then on each word costs two
accesses, and a fiber costs about 2 x W of them: a fiber of DIM 65,536 with
one coordinate takes about 2,048 cycles. This is the rate of any other
output array of a writer. A third client on the tile, such as a scanner,
lowers it to one word every three cycles.

Kernels use bitvector levels for their inner levels from memory to memory:
element-wise multiply with one operand's inner level in bitvector and the
other compressed, element-wise add written out as bitvector, inner-product
SpMSpM with the inner level of B in bitvector, and SDDMM with its mask in
bitvector. Each maps as in `Kernel mappings`_, with the scanner's mode or the
writer's ``mask`` bit, and the DIM register of that unit (K, J or the number
of columns), as the only change.

Largest job shapes
==================

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Resource
     - Limit per cluster
   * - Level buffer
     - 4 tiles of 32 KB (4096 words)
   * - Regions
     - 8 per tile, each a whole number of 32-byte lines
   * - Read streams
     - 16
   * - Write streams
     - 8
   * - Configuration entries
     - 4096 per descriptor

An input array must fit one region, so at most 32 KB: 8192 coordinates or
segment entries, 16384 BF16 values, or 8192 FP32 values. An input mask array
of a bitvector level holds at most 4,096 / W fibers, so 4 at DIM 65,536. Output regions are
drained during the job, so an output array is limited by its capacity
register, not by the tile. For SpMM with C in the level buffer, K x N BF16
values must fit one region: K up to 256 for N = 64, 128 for N = 128 and 32
for N = 512. The gathered forms of SpMM and SDDMM keep their dense operands
in memory, so one GATHER region for each gathered operand is needed, of at
least one row, and of the size given under `Gather streams`_ for full
rate. The inner-product SpMSpM mapping uses ten input arrays and five
output arrays, well within the 32 regions and 16 read streams of a cluster.

In row-wise SpMSpM the merge-accumulator spills a group whose partial rows
do not fit one pass. Every spill of a group holds the coordinates merged so
far, and it must fit C - n words of a SPILL region of S lines (C = 4S), where
n is the length of the previous spill. A row of X of at most 2S elements
therefore never overflows, which is 2,048 elements for a SPILL region of a
whole tile. A group that fits one pass (eight non-empty fibers and 512
elements) never spills. A longer row may fail as its spills grow, and the job
then ends with STATUS_OVERFLOW at the first element past the room. For
example, 17 partial rows of 300 disjoint coordinates spill 512, 1,024, 1,536
and 2,048 elements into a whole tile, and the fifth spill (2,560 elements)
passes its room of 2,048. Longer rows need spill to memory, which comes with
the outer-product dataflow.

Area
====

Most of the block's cells are in the clusters, and most of a cluster's
registers hold tokens in flight. The table gives the largest shares of the
whole block from ``make synth`` (cells and registers include the units inside
each unit).

.. list-table::
   :header-rows: 1
   :widths: 34 10 14 14 28

   * - Unit
     - Copies
     - Cells, share
     - Registers, share
     - What sets the size
   * - FIFO storage (``fb_fifo``), all users
     - 548
     - 20%
     - 42%
     - Depths from `Deadlock freedom`_ and the rate targets, below
   * - Scanner
     - 16
     - 17%
     - 22%
     - Word buffers, task queue and emit queue for one coordinate a cycle
   * - Merge-accumulator
     - 4
     - 16%
     - 18%
     - Eight-leaf tree of seven nodes, spill and dense paths
   * - Crossbar
     - 4
     - 12%
     - 6%
     - 32 sources by 40 destinations of 36 bits, a stage of two per
       destination
   * - Fiber DMA
     - 1
     - 12%
     - 14%
     - Read tags and reorder state, a drain engine per tile
   * - Configuration (shadow, active, check)
     - 4
     - 7%
     - 11%
     - Two copies of the configuration map; the check is 2%
   * - FP32 adder
     - 64
     - 9%
     - 4%
     - Two stages each, in the ALUs of the value units and reducers (32),
       the merge tree's nodes (28) and its dense rows (4)

The FIFOs are kept in flops. Each holds at most 4,096 bits, below the size
at which an array is mapped to a register-file macro, and the smallest macro
(128 x 64 bits) would leave more than nine tenths of its bits unused for an
8 x 64 FIFO while adding its halo to the floorplan. A FIFO also presents its
head in the cycle it is written, which the one-token-a-cycle handshakes of
the primitives rely on. The write engine's response addresses (128 x 43
bits) are above that size and take one register-file macro, which is read
only for an error response. The largest users of flops are:

* Scanner word buffers, 96 in all (a command queue of four and a buffer of
  four segment words or eight coordinate or value words per array). With a
  second reader the tile port is granted at most every second cycle, and a
  line read returns three cycles after its grant, so eight words of 64 bits
  (16 coordinates) keep the output busy for the time the next line takes.
  These 33,000 registers are 11% of the block's registers.
* Merge tree leaf and node FIFOs (four or eight entries at a leaf, six at a
  node). A node emits one element a cycle while its compare and add take two
  stages, and the six entries cover those stages, the node's output register
  and the parent's take.
* The primitives' input FIFOs of four entries and the 16-entry inputs that
  hold a fork's lead, whose depths the deadlock argument sets.
* The DMA's fill buffers, two beats of 256 bits per tile. A beat is written
  into its tile as four words over four cycles while the next one arrives, so
  one beat a cycle across four tiles needs two a tile.
* The queues of the tile ports, four fill words and four pops in each tile,
  and the third beat register of each drain engine. Their sizes follow from
  the four-cycle credit round trip of `Tile ports`_.

Features not yet built
======================

* Later formats and functions: multi-element and three-input
  intersection, the outer-product dataflow with spill to memory, FP8
  values, and SECDED on the level buffers.
