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

Streams
=======

A stream carries the tokens of one level role (coordinates, references or
values) from one output to one or more inputs. Stops are never merged, unlike
the merged form of the Onyx streams: every fiber ends with its own S0, and
every enclosing fiber ends after it with its own stop of its level. A
consumer can therefore count fibers. An outer fiber with no inner fibers is a
bare S1, and one whose only inner fiber is empty is ``S0 S1``. Back-to-back
stops are common and legal. A done comes exactly once, as the last token.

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

Primitives
==========

All primitives follow the same rules. An input FIFO of four entries, whose
ready is a flop, sits on each input. Outputs are registers, held until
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
     - The next row of a gather region (lands later)

All modes treat the other input tokens alike. An input EMPTY gives an
empty fiber (a bare S0), except in LOOKUP mode, where it gives a DATA token of
value 0. An input stop Sk gives S(k + 1), or passes unchanged in LOOKUP mode.
An input S3 is a stream error (SERR_STOP), except in LOOKUP mode. DONE
passes.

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

Done ends the level. The writer then writes the last, partly filled word,
marks its counts final and reports done. An EMPTY value token is written as
0. A coordinate that does not exceed its predecessor in the fiber is a
stream error (SERR_ORDER), and an element past the array's capacity is
SERR_OVERFLOW. Entries are packed into 64-bit words, and each word is
written once, when it is full or at done, because the SRAM has no byte mask.
A writer stalls while its output region is full.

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

The merge-accumulator lands later. Its input fibers end with S0 and a group
of fibers to merge ends with S1. The merged fiber of a group is emitted with
S0, an input S2 becomes S1, and done passes. In sorted mode up to eight
buffered fibers merge through an eight-leaf tree, and equal coordinates are
combined. Past eight fibers, or past its local buffer (two banks of 512 x 64
bits, one filling while the other merges), the merged fiber so far spills to
a SPILL region and joins the next round as leaf 0. In dense mode rows of up
to 1024 columns are accumulated in place, and the group's row is emitted as
``columns`` values and an S0.

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - Coordinates in
     - Values in
     - Output (sorted mode, coordinates / values)
   * - ``1 4 S0 2 4 S0 S1 D``
     - ``a b S0 c d S0 S1 D``
     - ``1 2 4 S0 D`` / ``a c (b + d) S0 D``
   * - ``S1 3 S0 S1 S2 D``
     - ``S1 e S0 S1 S2 D``
     - ``S0 3 S0 S1 D`` / ``S0 e S0 S1 D``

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
     - The fibers of a round are leaves 0 to 7 in arrival order. The values
       of equal coordinates are added up a balanced tree: (l0 + l1),
       (l2 + l3), (l4 + l5), (l6 + l7), then pairs of those, then the root. A
       leaf without the coordinate is left out. A spilled fiber is leaf 0 of
       the next round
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

X = B x C with both operands stored by rows. This mapping needs the
merge-accumulator and lands with it. C's row level is dense, so a
coordinate k of B is also the reference of row k of C.

.. list-table::
   :header-rows: 1
   :widths: 16 34 22 28

   * - Unit
     - Configuration
     - Inputs
     - Outputs
   * - Scanner 0 (Bi)
     - COMPRESSED, root ONCE
     - none
     - out0 to writer 0 crd, out1 to scanner 1
   * - Scanner 1 (Bk)
     - CMP_VALUE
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
     - MUL
     - repeater 0, scanner 2 out1
     - merge val
   * - Merge
     - SORTED
     - scanner 2 out0, value unit 0
     - crd and val to writer 1
   * - Writer 0, 1
     - WRITE_CRD (X level i), WRITE_CRD_VAL (X level j)
     -
     -

The partial rows B(i, k) x C(k, :) of one row i form a group, which the merge
sums into row i of X.

SpMM
----

X = B x C with C dense, K x N, for N of 64, 128 and 512. The row-wise form
uses the merge-accumulator in dense mode with ``columns`` = N and lands with
it: scanner 2 is DENSE_VAL with DIM = N and reads row k of C, the repeater
spreads B(i, k) over the row, value unit 0 multiplies, and the merge sums the
rows of a group. Writer 0 writes X level i and writer 1 writes the dense rows
with WRITE_DENSE. While C sits in the level buffer, it must fit one region
(see `Largest job shapes`_). Gather streams, which land later, lift that
limit by reading the rows of C from memory as the k coordinates arrive.

Before the merge-accumulator lands, SpMM runs in the inner-product form: the
inner-product SpMSpM graph with C transposed and stored dense, scanner 1 in
DENSE mode with DIM = N and scanner 3 in DENSE_VAL mode with DIM = K. This
takes K cycles per output element, against the nonzeros of the row in the
row-wise form.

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
and B. X has exactly the sparsity of M. With gather streams (later), the rows
of A and B are read from memory instead of the level buffer.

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

A(i, j) = sum over k and l of B(i, k, l) x C(k, j) x D(l, j), with B stored
as three compressed levels and C and D dense. This mapping uses two clusters
joined by the ring and the merge-accumulator in dense mode, and lands with
them. Cluster 0 scans B and, for each (i, k), accumulates the dense row
sum over l of B(i, k, l) x D(l, :). That row, with its k coordinate and the
i coordinates, goes over the ring to cluster 1, which multiplies it by row k
of C and accumulates the rows of each i into row i of A. The deepest stream
has four stop levels.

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
the output register and input FIFOs of the units on it. The Held column
gives that count for the short branch. The two outputs of one unit behave as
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
     - 6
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
     - 7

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
     - 6
   * - Row-wise: scanner 1 out0 and out1
     - repeater ref
     - scanner 2, repeater signal
     - Repeater 0
     - 1
     - 7
   * - SDDMM: scanner 0 out0 and out1
     - repeater ref
     - scanner 1, repeater signal
     - Repeater 0
     - 1
     - 6
   * - SDDMM: scanner 1 out0 and out1
     - writer 1 crd, value unit 1 b
     - repeater, scanners 2 and 3, value unit 0, reducer, value unit 1 a
     - Value unit 1, writer 1
     - 1
     - 6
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
     - 7

A gather fork (the same references to a gather stream and to the scanner
that reads the gathered rows) cannot deadlock, because the gather stream
waits only for room in its region, which the scanner frees as it reads.
Descriptors outside the documented mappings may deadlock, and the watchdog
then ends the job.

Watchdog limit
--------------

WDOG_LIMIT must exceed the longest interval in which a running job can
legally move no token and no AXI beat. While a fork branch stalls, even for
thousands of cycles, the other branch drains and moves tokens, so the
counter restarts. What remains is a job that waits only on memory. Its next
beat arrives within the memory's read or write latency (at most 400 cycles
in the testbench), plus the wait for a tag (a tag frees at least every 32
cycles once responses flow, because a burst drains into its tile at a
quarter of a beat a cycle), plus the time that 512 beats of other streams
take to leave the reorder buffer at one beat a cycle. That is below 1,400
cycles, plus any time the memory holds a ready or a response back. The reset
value of WDOG_LIMIT leaves a margin of about 700 over this bound. A finished
job waiting for a pending-completion entry is not counted, because its
watchdog stops once its sinks and writes are done.

Command processor
=================

Each class has its own front end, which reads ring entries and descriptors,
checks the header, allocates clusters, loads the shadow configuration one
entry a cycle and starts the job. Entries are read from the descriptor in
bursts into a small buffer, so loading runs at one write a cycle once the
first beat has arrived. A job controller tracks up to one running and one
loaded job per cluster, starts a loaded job in the cycle after its clusters
are idle, and ends one job a cycle. The watchdogs run per running job. A
completion engine takes ended jobs from the two pending buffers, urgent
first, and writes summaries and records.

Urgent doorbell to first read
-----------------------------

The budget below is the path from the write data handshake of UQ_TAIL to
``ARVALID`` of the urgent ring-entry read, with the urgent front end idle.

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
     - The idle front end sees HEAD differ from TAIL and presents the entry
       read, which the DMA's urgent command queue takes
     - 0
   * - 3
     - A tag is taken from the urgent pool and the burst is registered
     - 1
   * - 4
     - AR arbitration (urgent command reads first) and AR output register
     - 1
   * - 5
     - A normal address already presented waits for ``ARREADY``
     - memory
   * -
     - Total without step 5
     - 3

Two rules keep the path free of other traffic. One of the eight urgent tags
is kept for urgent command reads, so step 3 always finds a tag even when the
urgent job ahead holds every other urgent tag for its fills. Urgent command
reads go ahead of urgent data reads at step 4, so fills queued for the
running urgent job do not delay the entry read. Without these, a second
urgent doorbell arriving while the first urgent job's fills hold all eight
tags under 400 cycles of memory latency would wait about 300 cycles. The
normal class can add only step 5, since an AXI address cannot be withdrawn.

Fiber DMA
=========

The read engine issues one burst a cycle. A stream's bursts cover its byte
range rounded up to whole beats, in address order, split at 256-byte
boundaries. A tag is taken when the burst's address is issued, and it is
freed when the last beat of the burst has left the reorder buffer. The
reorder buffer holds 64 x 8 beats of 256 bits (512 x 256 in one 1R1W RAM),
so ``RREADY`` never falls and 512 beats cover 400 cycles of latency at one
beat a cycle. Each stream keeps its tags in issue order and delivers beats
in that order. One beat a cycle leaves the buffer, from an urgent stream
first, otherwise round robin over streams whose destination has room, so one
full fill queue blocks no other stream. Each tile has a fill queue that
writes the four words of a beat through the tile arbiter, one word a cycle.

Each tag, fill-queue entry and staged write burst carries the number of the
job that issued it. At a job end, in the same cycle as the cluster flush,
the job's tags are marked to discard, leave their streams' order lists, and
its fill-queue entries and staged bursts without an address are dropped.
Its read responses are then received and dropped, and their tags freed. Fill
writes into a tile are dropped unless they carry the tile's current job
number, so no beat of an ended job reaches the next job's regions.

Each class has a write stager with two 256-byte buffers. It pops an output
region word by word into a buffer, issues the address once the burst is
complete, and then sends its W beats. A burst runs to the next 256-byte
boundary, or ends short only at the end of an array, once the writer's count
is final. The last beat of an array carries the strobes of the array's end,
and its strobed-off bytes are driven as zero. The fill queue of a tile holds
two beats.

Bandwidth condition
-------------------

A tile takes one word a cycle, a quarter of a beat. Full AXI read bandwidth
(one beat a cycle) therefore needs fills into four or more tiles at once,
each with its port not taken by other clients, streams long enough for
eight-beat bursts, and memory latency of at most 512 cycles. The bandwidth
figure is measured under that condition. Writes run at up to one word a
cycle for each class, because each class has one stager popping one word a
cycle.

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
job survives. Its checks are evaluated continuously and reported two cycles
after the write that caused them. A start copies shadow to active in one
cycle in all clusters of the job. A flush resets the active copy, each
unit, FIFO, crossbar stage, tile client and region pointer of the job's
clusters in one cycle, and leaves the shadow copy alone.

Level-buffer tile
-----------------

A tile is one 4096 x 64 single-port SRAM with a table of eight regions
(base, size, fill or producer pointer, consumer pointer). Bases and sizes
are counted in lines of four words (32 bytes). Nine clients share the port:
four scanners, two writers, the merge-accumulator, the DMA fill and the DMA
drain. A round-robin arbiter grants one eligible request a cycle, and read
data returns three cycles after the grant, in order per client.

A read of an input region is eligible only below the region's fill pointer,
so a job starts while its inputs load. An output region is circular: a
writer's append is eligible only while the region has room, and a drain pop
only while it holds a word.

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

Ring
----

The ring lands later. The four clusters form a bidirectional ring with four
lanes in each direction. Each link is a two-stage elastic pipeline with
registered ready at both ends, and each stop adds one register, so a ring
hop takes three cycles. A job uses only the links and stops inside its own
run of clusters.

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
segment entries, 16384 BF16 values, or 8192 FP32 values. Output regions are
drained during the job, so an output array is limited by its capacity
register, not by the tile. For SpMM with C in the level buffer, K x N BF16
values must fit one region: K up to 256 for N = 64, 128 for N = 128 and 32
for N = 512. The inner-product SpMSpM mapping uses ten input arrays and five
output arrays, well within the 32 regions and 16 read streams of a cluster.

Features not yet built
======================

The interface lists the registers and encodings of the first three items.
Until they land, a descriptor that enables them is rejected.

* Merge-accumulator, and with it row-wise SpMSpM and the row-wise SpMM.
* Ring stop, and with it fused MTTKRP over two clusters.
* Gather streams, the scanner's GATHER mode, GATHER and SPILL regions, and
  the gather sink.
* Later formats and functions: a bitvector level format, multi-element and
  three-input intersection, the outer-product dataflow with spill to memory,
  FP8 values, and SECDED on the level buffers.
