==========================
Finback-SpTA design review
==========================

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the budgets recomputed. Each fault below was
shown with a failing case and fixed in the architecture before the RTL was
written. A second review of the updated plan found the cases R2-1 to R2-5,
and a review of the changes to class isolation found R3-1 to R3-6. The
specification of the merge-accumulator, the ring and the later class-isolation
changes was reviewed while their RTL was being written, and that review found
R4-1 to R4-16, whose fixes went into the specification and the RTL. The
specification of gather streams was reviewed before their RTL was merged,
and that review found R5-1 to R5-11. The deeper coordinate input of the
merge-accumulator was reviewed in the same way (R6-1 to R6-4). The
configuration check when it became a walk over the shadow copy, the
double-buffered dense rows of the merge-accumulator, the rebuilt write
engine of the fiber DMA and the deeper inputs of the gather forks were
reviewed in the same way (R7-1 to R7-9). The write-response tracking of
the fiber DMA was reviewed when it was sized for 400 cycles of write
response latency (R8-1 to R8-3), and the registered boundaries between the
command processor, the DMA, the clusters and the ring links (R9-1 to R9-8)
and the registered ports between the DMA and the tiles (R10-1 to R10-5)
while their RTL was written. These three changes were then reviewed from the
requirements and the specification alone, and each case was worked through
the RTL (R10-6, R10-7 and R11-1 to R11-8). The write drain's count of
appended words, the fix of R10-7, was reviewed in the same way (R12-1 to
R12-9). After release 1.0 the streams without stops, which the specification
had left open, were worked through every unit (R13-1).
The specification carries the fixes. The last column names the test or run
that exercises each case; whether it passes is recorded with the test results
in the README, and a test that fails there is listed among the known issues.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 33 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR1
     - With merged stops, an entirely zero operand and a single empty fiber
       give the same stream (``S2 D``), so a reducer or writer cannot count
       fibers and writes values without coordinates.
     - high
     - Stops are never merged. Every fiber ends with its own S0 and every
       enclosing fiber with its own stop.
     - top-level ``empty_fibers`` and ``zero``
   * - DR2
     - With merged stops, the dropper removes a fiber whose stop is S1 and
       loses the level-1 stop (``4 6 S0 D`` instead of ``4 6 S1 D``).
     - high
     - Follows from DR1: the dropper removes only the bare S0 of a dropped
       fiber, and higher stops pass.
     - primitive unit test (dropper, S1 kept)
   * - DR3
     - An aborted job followed at once by a new job on the same cluster: the
       old job's queued fill beats and late read responses land in the new
       job's regions, and a half-staged write burst mixes both jobs.
     - high
     - Tags, fill-queue entries and staged bursts carry a job number. The
       flush cycle discards the job's tags, queued fills and unissued
       bursts, and fill writes check the job number.
     - cluster unit test (flush, then start at once), top-level ``wdog``,
       ``axi_err`` and ``abort_sweep``
   * - DR4
     - The shadow configuration keeps an earlier job's routes and streams, so
       stale streams refill the new job's regions and a stale route forks an
       output to an idle unit. A rejected load leaves partial writes.
     - high
     - Every load first resets the shadow copy to the idle image. A failed
       load is never made active. Enabled units with unrouted ports are
       rejected.
     - cluster unit test (shadow checks), top-level ``desc_err``
   * - DR5
     - An input array that ends inside a beat is filled past its region into
       the next, or its fill pointer stops inside a line and a reader waits
       for ever.
     - high
     - Region bases and sizes are whole lines, fills move whole beats, and
       line reads stay inside the region.
     - top-level ``region_edge``
   * - DR6
     - The completion tail and interrupt move when the record is issued, so
       software reads a stale record, a record error arrives after software
       took the record, and the summary can land after the record.
     - high
     - Summary, its response, record, its response, then tail and interrupt.
       A record error is fatal and the tail stays. A summary error is
       reported in the record.
     - command processor unit test, top-level ``axi_err``
   * - DR7
     - One command sequence serves both rings, so an urgent doorbell waits
       behind a normal descriptor load of hundreds of cycles, against a
       40-cycle target.
     - high
     - A front end per class. The urgent entry read goes straight to the
       urgent DMA queue, and the path is budgeted stage by stage.
     - top-level ``urgent``
   * - DR8
     - A scanner sharing its tile with a second reader reaches about 0.8
       coordinates a cycle with random references, and value fibers fall to
       between 0.5 and 0.64.
     - high
     - Every array of a scanner can sit in any tile of its cluster, reads run
       ahead of the consumer, the next segment pair is fetched during the
       current fiber, and the measured placements are fixed.
     - scanner unit test (rate at both placements)
   * - DR9
     - A completion ring shared by both classes holds the urgent cluster
       while software drains normal records, so urgent latency depends on
       normal traffic.
     - medium
     - Clusters are freed at job end. Each class has a pending-completion
       buffer of two, and urgent records go first.
     - top-level ``cq_full``
   * - DR10
     - One stream into a busy tile takes every normal tag, leaving the other
       streams one tag per tag freed. Full width also needs four tiles
       filling.
     - medium
     - A stream holds at most 16 tags. The four-tile condition is stated with
       the bandwidth figure.
     - DMA unit test (stream tag cap, bandwidth)
   * - DR11
     - An operand must fit one 32 KB region, so SpMM with 512 BF16 columns
       is limited to K of 32, and partial outputs of split jobs cannot be
       summed.
     - medium
     - Gather streams read dense rows from memory into a circular region as
       references arrive (lands later).
     - not yet tested
   * - DR12
     - A single-path FP32 adder misses the two-stage timing budget by about
       0.25 ns.
     - medium
     - Dual-path adder (near and far) with a compound adder and
       leading-zero anticipation, cut after alignment, shared by all FP32
       users.
     - FP32 unit test, synthesis of the FP32 cells
   * - R2-1
     - A job that ends normally still has reads in flight (a 32 KB fill into
       one tile behind an all-zero operand). Its clusters are freed, the
       next job starts, and the old tags, fill pointers and lines feed it
       stale words. A late error response hits a job already reported good.
     - high
     - Every job end, normal or not, flushes the clusters and discards the
       job's DMA reads in the same cycle. The record waits until those reads
       have drained, and an error response to a discarded read is dropped.
     - top-level ``fill_in_flight``
   * - R2-2
     - A job asking for more clusters than its class owns (an urgent job of
       two clusters after reset) waits for ever and blocks every later job of
       its ring.
     - high
     - A cluster count of zero or above the longest run the class owns is
       rejected with STATUS_DESCRIPTOR, and the ring goes on. A waiting job
       is checked again when URGENT_CLUSTERS changes.
     - top-level ``desc_err``, command processor unit test
   * - R2-3
     - A second urgent doorbell arrives while the first urgent job's fills
       hold all eight urgent tags under 400 cycles of latency, so the entry
       read waits about 300 cycles.
     - high
     - One urgent tag is kept for urgent command reads, and these go ahead of
       all other urgent requests.
     - top-level ``urgent``, DMA unit test
   * - R2-4
     - A finished job whose end is held by a full completion ring moves
       nothing, and the watchdog times it out although its result is
       complete.
     - medium
     - The watchdog of a job stops once its sinks are done and its writes
       are done.
     - top-level ``cq_full``, command processor unit test
   * - R2-5
     - Flushing subnormals turns the exact BF16 product 2^-70 x 2^-70 into
       0 and 1.5 x 2^-126 - 2^-126 into 0, breaking the exact-product and
       error-bound requirements, while a flushing reference model hides it.
     - high
     - FP32 subnormals are supported in every cell and in the reference
       model (gradual underflow, round to nearest even), with the extra
       shifts inside the two-stage timing budget.
     - FP32 unit test
   * - R3-1
     - An urgent job alone holds at most eight tags, so at 400 cycles of
       latency it reads 0.16 beats a cycle, a sixth of a normal job's rate.
     - high
     - Each class is capped at 56 tags, and each freed tag goes to a waiting
       urgent read first.
     - DMA unit test, top-level ``isolation``
   * - R3-2
     - Urgent descriptor reads share the eight urgent tags with the running
       urgent job's fills, so an urgent descriptor loads at 0.08 to 0.64
       writes a cycle.
     - medium
     - Fixed by R3-1. Urgent command reads go ahead of urgent fills for
       each freed tag.
     - Command processor and DMA unit tests
   * - R3-3
     - An urgent doorbell that arrives while the urgent front end loads an
       earlier job waits for that load, thousands of cycles for a long
       descriptor.
     - high
     - An entry fetcher reads ring entries ahead of the loader, up to four,
       and hands them over in ring order.
     - Command processor unit test, top-level ``isolation``
   * - R3-4
     - With the kept tag shared by ring-entry and descriptor reads, a
       descriptor burst that holds it under 400 cycles of latency, while
       urgent fills hold the rest, delays the next entry read by a round
       trip.
     - high
     - The kept tag serves urgent ring-entry reads only. Descriptor reads
       share the urgent class's other 55 tags with fills and go ahead of
       them.
     - DMA unit test, top-level ``isolation``
   * - R3-5
     - An urgent class holding 55 tags can fill the whole read bandwidth,
       and with urgent beats always first out of the reorder buffer no
       normal tag frees while urgent jobs keep coming, so a normal job can
       reach the watchdog limit.
     - high
     - After 15 urgent beats in a row with a normal beat ready, the next
       beat out of the reorder buffer is normal. The normal wait is bounded
       in the architecture's watchdog limit.
     - DMA unit test, top-level ``isolation``
   * - R3-6
     - The outcome of an URGENT_CLUSTERS write is given for waiting jobs
       only, not for running, loaded and not yet checked jobs of either
       class, nor for a cluster that changes class under a running job.
     - medium
     - The outcome is specified for each, in the interface's table of
       requests that meet.
     - Top-level ``isolation``, command processor unit test
   * - R4-1
     - One kept tag covers one urgent ring-entry read. With normal fills on
       56 tags and urgent fills on the rest, a second doorbell 10 cycles
       after the first waits for a normal tag to free, about 340 cycles at
       400 cycles of latency. A doorbell that moves TAIL by two fails the
       same way.
     - high
     - Four tags are kept, one per fetcher slot. Any other read is granted
       only if four tags stay free or held by urgent ring-entry reads, and
       the urgent class's other reads are capped at 52 (416 beats).
     - DMA unit test (two and four entry reads 10 cycles apart and back to
       back, beside 56 normal tags and beside 52 urgent fills), top-level
       ``isolation`` (four doorbells 10 cycles apart beside 52 urgent fills)
   * - R4-2
     - The 16-tag stream cap was stated for every burst, so 16 urgent
       descriptor bursts in flight would hold back the next ring-entry read
       of the class for a round trip, while the watchdog bound counted 17.
     - medium
     - The cap applies to the 64 data streams only. The command streams are
       bounded by the front end's credit of 128 beats and its four slots.
     - DMA unit test (urgent entry read during a 120-burst descriptor load)
   * - R4-3
     - SpMM with N = 512 and one nonzero per row of B: the merge takes 514
       pairs, then emits 512 values before it takes the next group, so it
       runs at 0.49 pairs a cycle against the stated one a cycle.
     - medium
     - The single-row layout stays. The rate table, the merge's rate text
       and the SpMM mapping state that a group of E input pairs takes about
       E + ``columns`` + 12 cycles. Double-buffered rows are a known issue.
     - Merge-accumulator unit test (``merge_dense_rate``, within a group
       only). The group rate is not measured
   * - R4-4
     - A dense fiber of even columns needs a read and a write in bank 0
       every cycle, which a single-port bank cannot give, yet the text
       claimed one update a cycle from the column interleave.
     - medium
     - Each bank is stated to be a 1R1W RAM, and the interleave argument is
       dropped.
     - Merge-accumulator unit test (``merge_dense_rate``, fibers of even
       and of odd columns)
   * - R4-5
     - A scanner array placed in the merge's SPILL region passes every
       check, and the job may stall, read words being spilled or be
       rejected, depending on the reading.
     - medium
     - Check 15 rejects an array that an enabled scanner's mode reads when
       it is not in an INPUT region.
     - Cluster unit test (shadow checks), top-level ``desc_err``
       (``scanner_spill``)
   * - R4-6
     - The dense contribution flags were said to clear only on a flush, so
       group ``1 S0 S1`` after group ``0 S0 S1`` would keep the first
       group's value in column 0.
     - low
     - Each column's flag clears as the column leaves in the row, and a
       flush clears them all. The RTL already did so.
     - Merge-accumulator unit test (``dense_64`` to ``dense_1024``, two to
       five random groups back to back)
   * - R4-7
     - A four-cluster job may inject lane 0 at clusters 0 and 2 and eject
       it at 1 and 3, which code 14 accepts, while the interface said each
       lane carries one stream.
     - low
     - Each lane segment carries at most one stream, so a lane of a
       four-cluster job may carry two streams on disjoint segments.
     - Top-level ``ring`` (one stream a lane). No test has a lane with two
       streams
   * - R4-8
     - A descriptor whose last entry is a bad lane write: its ring check
       is reported two cycles after the write, and a loader that samples
       after one cycle starts a job whose tokens leave its run.
     - low
     - The job life cycle states that the check stage samples the checks
       three cycles after the last entry, after the ring checks.
     - Command processor unit test (last entry a bad lane write, clusters
       idle), top-level ``desc_err`` (``ring``)
   * - R4-9
     - Normal descriptor bursts took every freed normal tag ahead of normal
       fills. Back-to-back 4,096-entry descriptors on two clusters keep a
       normal stream on a third cluster without a tag past WDOG_LIMIT, so a
       legal job ends with STATUS_TIMEOUT.
     - high
     - When a normal command read and a normal fill both wait and the last
       normal grant was a command read, the fill goes first. The watchdog
       bound is restated with 64 command grants (126,600 cycles).
     - DMA unit test (grant order of 60 descriptor bursts beside
       saturating normal fills)
   * - R4-10
     - With normal fills on 56 tags that have not yet freed, an urgent
       descriptor gets few tags and loads 256 entries well below one write
       a cycle, against the stated rate.
     - medium
     - The rate is stated for the case in which 13 tags are free to the
       urgent class. The figure without them is measured and listed among
       the known issues.
     - DMA unit test (descriptors of 256 and 4,096 entries just after
       normal fills took 56 tags)
   * - R4-11
     - An urgent fill already on AR with ``ARREADY`` low delays the next
       urgent entry read past the bound, which exempted only a normal
       address.
     - medium
     - The exemption covers one read address of either class already
       presented. The top-level measurement subtracts the cycles in which
       another address waits on AR.
     - DMA unit test (urgent fill held on AR for 30 cycles), top-level
       ``isolation``
   * - R4-12
     - After a fatal error no record is written, so pending-completion
       entries never free, later jobs cannot end, and read-ahead jobs never
       start, against the text that says they end and run.
     - medium
     - After a fatal error ended jobs leave their pending buffers without a
       summary or record, so running and read-ahead jobs run, end and free
       their clusters.
     - Command processor unit test (record error with three jobs running
       and entries read ahead)
   * - R4-13
     - The Rings section read only the entry at HEAD, which forbids the
       read-ahead of the fetcher.
     - low
     - Entries are read from HEAD up to TAIL, up to four ahead of the
       loader, and HEAD advances as each entry's data arrives.
     - Command processor unit test (doorbell moving TAIL by three)
   * - R4-14
     - The outcome of an URGENT_CLUSTERS write did not cover a job in the
       middle of its shadow load.
     - low
     - Such a job keeps its clusters and its class, like a loaded job.
     - Command processor unit test (URGENT_CLUSTERS write during a
       480-entry load)
   * - R4-15
     - The list of features not yet built said the interface holds
       registers for its first two items, but only gather streams have
       any.
     - low
     - "The first item".
     - None (document only)
   * - R4-16
     - Row-wise SpMSpM whose group has 17 partial rows of 300 disjoint
       coordinates overflows a whole-tile SPILL region at the fifth spill,
       and no row limit was stated.
     - medium
     - Largest job shapes states that rows of X up to 2S elements never
       overflow a SPILL region of S lines, and that a longer row may end
       with STATUS_OVERFLOW. The testbench sizes each row-wise SPILL region
       for two spills of a full row of X, so the random cases stay within
       the limit.
     - Top-level ``rowwise_overflow`` (a SPILL region of one line),
       ``rowwise_bf16`` and ``rowwise_int``. The 17-row case is not a test

   * - R5-1
     - SDDMM with K = 16: a row is one line in a GATHER region of one
       line. After row p is freed, row p + 1 lands in the same words, and
       the scanner serves its first word from its line, so row p's values
       leave as row p + 1.
     - high
     - Freeing a row drops the scanner's line and its memory of the last
       word read.
     - Scanner unit test (region of exactly one row, DIM 1 and 16)
   * - R5-2
     - SDDMM with K = 100: rows of 25 words are padded to 28. The scanner
       reads word 24, and its POP of 28 words is granted before the fill
       writes words 25 to 27, so the region frees words not yet filled and
       the next row's reads are granted on stale words.
     - high
     - A POP of a GATHER region is eligible only once every word it frees
       has been filled.
     - Scanner unit test (DIM 17 and 15, fills at random delays), top-level
       gathered SDDMM
   * - R5-3
     - The free count fell when a row was handed to the DMA, after the
       room check. Two rows that pass the check while one waits in the
       request port take the same room, and the third row overwrites a row
       the scanner still reads.
     - medium
     - The count falls in the cycle the row is reserved, one row a cycle,
       and a free in the same cycle is applied with it.
     - Cluster unit test (region of two rows, DMA port held not ready)
   * - R5-4
     - A region table with a fill pointer and a consumer pointer cannot
       tell a full GATHER region from an empty one, so a full region looks
       empty and the scanner waits for ever.
     - medium
     - The region keeps a count of words filled and not yet freed.
     - Scanner unit test (region exactly one row large), top-level gather
       fork stall
   * - R5-5
     - A row that wraps at the region's end read past the end by the
       scanner's region rule, which reports SERR_REGION.
     - medium
     - GATHER reads wrap from the region's last line to its first, and
       never pass its end.
     - Scanner unit test (rows that wrap)
   * - R5-6
     - The region size rule left out the row being read: one row of 512
       values gives about 55% of the rate at 400 cycles of latency.
     - medium
     - ceil(T / R) + 1 rows, with a table for N of 64, 128 and 512.
     - Top-level gathered SpMM measurement at N = 64 and 512
   * - R5-7
     - Read-ahead is bounded by the references that the scanner's branch of
       the fork holds, about seven, whatever the region's size, so short
       rows cannot hide 400 cycles of latency.
     - medium
     - Stated, with the SDDMM rate below K of about 64. No deeper FIFOs,
       because no rate is required for gathered SDDMM.
     - Top-level gathered SDDMM at K = 64 (rate printed)
   * - R5-8
     - "K is limited only by the 32-bit reference" ignores the stream's
       32-bit length, which bounds K times the stride to 4 GB.
     - medium
     - The limit is stated with K for N = 512.
     - None (document only)
   * - R5-9
     - A gathered SpMM descriptor with the gather input unrouted passes its
       checks, and scanner 2 waits for ever on row 0. A gather input fed
       from another source than its scanner's input gives wrong rows.
     - medium
     - Code 10 also rejects a GATHER stream whose gather input is
       unrouted, and a GATHER scanner whose input selects another source
       than the gather input of the stream that fills its region.
     - Cluster unit test (both cases)
   * - R5-10
     - The gather fork argument assumed the scanner frees rows once their
       references reach it, which in SDDMM needs its partner scanner to
       keep pace through a repeater fed from the same fork.
     - low
     - The argument gives the step for SDDMM.
     - Top-level gathered SDDMM and gather fork stall
   * - R5-11
     - Wording: codes 7 and 8 named fill streams where a GATHER stream's
       length is the dense array's; ``err_info`` did not name the read
       streams unit; reserved gather source bits had no outcome; the check
       report delay read one cycle in one place and two in another; the
       SpMM row length left out ``val_wide``.
     - low
     - Codes 7 and 8 name FILL read streams, ``err_info`` covers the read
       streams unit, reserved bits are code 11, checks are reported at
       most two cycles after the write, and the row length gives 4N with
       ``val_wide``.
     - None (document only)

   * - R6-1
     - The merge-accumulator section gave input 0 a FIFO of 16 entries and,
       a few lines below, four entries on each input, so a model built from
       the later sentence runs the row-wise fork at half rate.
     - medium
     - The depths are given once (16 and 4), and the primitives' rule allows
       a unit to state a deeper FIFO.
     - Top-level ``gather_measure`` (multiplies a cycle at N = 64 and 512)
   * - R6-2
     - The value branch's extra latency was given as about 12 cycles. From
       the unit latencies it is 10 (repeater 2, value unit 6, two hops).
     - low
     - 10 cycles, against 18 tokens held.
     - None (document only)
   * - R6-3
     - Fused MTTKRP had no unit table or fork rows, and its merge outputs
       feed a join in the far cluster, not only a writer.
     - low
     - The MTTKRP mapping gives its units, routes, lanes and forks, each
       with its lead.
     - Top-level ``mttkrp_bf16`` and ``mttkrp_int``
   * - R6-4
     - The row-wise scanner 1 fork's Held count read 7, where its short
       branch ends at the join and holds 6.
     - low
     - 6.
     - None (document only)
   * - R7-1
     - If the walk kept only the first failing step, overlaps in tile 1
       (0, 1) and tile 0 (6, 7) would give tile 1, since all four tiles
       take pair k at step k, and reducer 0 with op MUL (step 0) would win
       over writer 1 in mode 3 (step 1). The interface orders tile 0 and
       the writer first.
     - medium
     - The architecture keeps one group per ordered list of the findings
       table, so writers and reducers are separate groups with writers
       first, and the overlap record is replaced only by a lower tile. The
       RTL already did both.
     - Cluster unit test (both overlaps, then a lower pair of tile 0, and
       both code 11 faults)
   * - R7-2
     - A GATHER region is walked at step 8t + r, before the read stream that
       fills it and the scanner that reads it, and gather inputs 38 and 39
       before the streams. Built from the listed summaries, the check
       rejects a legal gathered SpMM with its region in tile 0 region 2,
       stream 9 and scanner 2.
     - medium
     - None needed in the RTL, which compares each region with all 16 read
       streams and four scanners, and each gather input with all 16
       streams. The architecture's table and text now say so.
     - Cluster unit test (that layout passes, then not filled, not read,
       and an unread input 38 and 39, each alone). Top-level
       ``gather_desc``
   * - R7-3
     - The interface had the walk start in the cycle after a write and
       end 42 cycles after it starts (W + 43), while both documents gave
       the findings as final at W + 42.
     - low
     - The interface gives the timing once, from a write or clear in cycle
       W: nothing in W + 1 to W + 41, final in W + 42. The architecture
       gives step k in W + 1 + k and the choice at step 40. The RTL
       already met W + 42.
     - Cluster unit test (a fault at step 0 and at step 39, none in
       W + 41 and final in W + 42)
   * - R7-4
     - The dense-mode text said that bank contents are never read before
       they are written again. With two columns a word, an update of
       column 4 after a flush reads word 2 and writes column 5's stale or
       never-written half back.
     - low
     - The architecture says that an update writes back its word's other
       half, and that a column whose flag is clear is emitted as zero
       whatever its half holds. The RTL already selected zero.
     - Merge unit test (groups that update only some columns of a word
       after a flush)
   * - R7-5
     - A job end in the cycle one of its write bursts is picked, or its
       last beat is written to staging, had no stated outcome. The burst
       could be both freed and staged, so its buffer went to two later
       bursts and another job's bytes were overwritten, or a late pick
       took the next job's words.
     - high
     - A pick of the ending job in the end cycle takes no buffer and no
       engine entry. A burst is staged only if its last beat was written
       before the end cycle, otherwise it is freed with the engine's
       bursts, so each buffer is freed once. The interface has a row for
       the case, and assertions check that every staged-queue entry holds
       exactly one buffer.
     - DMA unit test (a job end in each cycle from a burst's pick to past
       its staging, beside a job that takes the freed buffers)
   * - R7-6
     - The interface said that an ended job stays busy until its write
       responses arrive. No such state exists, and holding the clusters
       would contradict the End step and delay a restart on them.
     - low
     - The completion record waits for the responses, in order per
       ``AWID``, and the clusters are free from the next cycle.
     - Top-level ``ring_abort``, ``abort_kinds`` and ``abort_sweep``
   * - R7-7
     - The test plan said the write path takes three rows of X before
       ``gather_stall``'s merge stalls. The 16 staging buffers of a class
       take about 17 rows of N = 64 FP32, more than the test's job had, so
       the fork never waited.
     - low
     - The test runs an SpMM of 40 rows of X and reports the rows taken
       during the hold (14 after the hold began).
     - Top-level ``gather_stall``
   * - R7-8
     - Gathered SDDMM at K = 32 needs 13 rows ahead. The GATHER scanner's
       branch was counted as a destination stage, a FIFO of four, two
       multiply stages and the row being read, about nine references, so
       the stream would run eight rows ahead at about 0.6 of its rate.
     - medium
     - None in the RTL, because the branch holds 20 tokens (four decode and
       multiply registers, a task queue and an emit queue of four), 16 rows
       ahead at eight nonzeros a mask row. The port monitor finds the
       scanners' inputs full in 3% of the cycles and the mask inputs in
       92%. The run-ahead text names every bound on the lead with its
       value.
     - Top-level ``gather_measure`` with ``+port_stats``,
       ``gather_mask_rows``
   * - R7-9
     - Input b of value unit 1 and input 0 of writer 1 drop a mask token
       only after the pair's sum has left the reducer, about 20 cycles after
       its row is read. At R = 33 they hold 15 mask values, and with four
       nonzeros a mask row up to four S0s between them, 19 tokens in 18
       entries, against "four or more nonzeros leave room".
     - medium
     - The count includes the previous pair's token, and mask rows of five
       or more nonzeros leave room at K = 32. The inputs keep 16 entries,
       because rows of four lost nothing measurable against 32 entries and
       the skewed mask of ``gather_measure`` under 1%.
     - Top-level ``gather_mask_rows`` (K = 32, four, five and eight
       nonzeros in every mask row)
   * - R8-1
     - B at 400 cycles with 16 response entries. Each class queued at most
       16 bursts for their responses, 128 beats, so W stayed at one beat a
       cycle only up to about 128 cycles of response latency. At the 400
       cycles that the read path is sized for, W ran at about a third of a
       beat a cycle, and no test measured it.
     - high
     - Each class has a response queue of 64 entries, enough for one beat
       a cycle up to about 470 cycles, and the classes keep their own
       queues so that urgent addresses never wait for normal responses.
       The bursts' addresses, 5,504 bits for both classes, are kept in a
       shared RAM macro that is read only for an error response. The
       interface gives the 64 bursts per ``AWID``.
     - DMA unit test (``dma_w_beats_per_cycle_b400``,
       ``dma_w_beats_per_cycle_urgent_b400``,
       ``dma_w_beats_per_cycle_both_b400``, ``dma_urgent_aw_wait_b_full``)
   * - R8-2
     - The count of a job's bursts waiting for responses had 6 bits, sized
       for two queues of 16. With 64 bursts of one job in flight it would
       wrap, and the job's writes would be reported done before its
       responses, so a write error could arrive after its completion
       record.
     - high
     - The count has 8 bits, enough for both queues full. A write error on
       the first or last burst of a long train reports that burst's job and
       address, and the later bursts still leave the count.
     - DMA unit test (one job with all 64 bursts waiting for responses,
       SLVERR on the last of a train of 64 bursts, DECERR on the first,
       each job's writes done only after its last response)
   * - R8-3
     - With the addresses in a RAM, the reported address is the RAM's read
       data. A second error response read while the first report waits
       behind a read error would replace the first address, and a read of
       a word in the cycle it is written would return the old word.
     - medium
     - No response is taken while a write error waits, so the read data
       holds until the report has been passed on. A response can come only
       after the burst's last W beat, at least three cycles after the word
       is written, and an assertion checks that no error read meets the
       word's write.
     - DMA unit test (32 write errors returned back to back while read
       errors of another job hold the error port and urgent bursts pass
       through the RAM, each write error's address once;
       ``dma_write_error_held_cycles``)
   * - R9-1
     - A loaded job starts one cycle after the flush of its clusters. If
       the start took a shorter way than the flush, the units would take
       the new configuration before the old job's flush. If the DMA took
       the start with the clusters, it would copy the stream tables before
       the active copy holds them, and a DMA start before the tiles take
       the job number would drop the new job's first fill.
     - high
     - Flush, start, clear and configuration writes pass the same two
       registers into every unit. The DMA takes the discard with the flush
       and the start one cycle after the clusters, in the cycle the tiles
       take the job number.
     - Cluster unit test (flush and start in consecutive cycles, late fills
       dropped). Top-level ``abort_kinds`` (the next job waits for the
       aborted one), ``ring_abort``
   * - R9-2
     - Abort of a two-cluster job. With the ring links flushed straight
       from the command processor, a link would be emptied two cycles
       before its stops, and a stop could send a token of the ended job
       into the emptied link.
     - high
     - The ring links take the flush through two registers, so the stops
       and links of the run are flushed in one cycle with the units.
     - Ring unit test (clusters 0 and 1 flushed in mid-stream beside a
       running job). Top-level ``ring_abort``
   * - R9-3
     - The stream error of a flushed job reaches the command processor's
       input until three cycles after the flush acts. A job started in the
       cycle after the end would read it in its own first cycles and end
       with the old job's error.
     - high
     - The command processor reads the stream errors of a job from the
       fifth cycle after its start. The cluster's error register is
       sticky, so an error of the new job is still read then.
     - Command processor unit test (stream error, then the loaded job on
       the same cluster). Top-level ``abort_kinds``
   * - R9-4
     - With the end conditions read from the fourth cycle after the start,
       a job would see sinks done from the idle configuration and writes
       done from a DMA that has not taken its start, and end at once with
       nothing done.
     - high
     - The end conditions are read from the fifth cycle after the start,
       when sinks done of the new configuration and the DMA's writes done
       have come back. The DMA also counts a start that is still in its
       boundary registers as busy, which alone keeps writes done low from
       the third cycle. Each measure closes the case by itself.
     - Command processor unit test (stand-ins with the boundary latency,
       an idle cluster reporting sinks done). Every top-level test. The
       restart with no DMA writes of R11-1 tells a guard of four cycles
       from five
   * - R9-5
     - The check stage sampled the findings 43 cycles after the last
       entry, four cycles before they now reach it, so a descriptor whose
       last entry fails a check would start.
     - high
     - The check stage waits 47 cycles.
     - Top-level ``closure_cfg_interrupt`` (the last of 4,096 entries
       fails), ``closure_cfg_pairs``. Command processor unit test
   * - R9-6
     - The DMA copies the stream tables two cycles after the clusters
       start, so a gather request sent sooner would find no gather stream.
     - low
     - None needed. The first request of a gather front end needs a
       reference through a scanner's tile read, the crossbar, the
       three-stage multiply and the request register, at least eight
       cycles after the start. The DMA's assertions check it.
     - Top-level ``gather_abort`` and the gather tests
   * - R9-7
     - The command processor sees the DMA's job idle two cycles late, so
       the completion of an ended job could use a value from before the
       discard reached the DMA.
     - medium
     - None needed in the command processor. The DMA holds a job busy from
       its start until its discard and while any of its reads or sent
       bursts is outstanding, so an older value only says busy. The
       command processor unit test's DMA stand-in had reported a running
       job idle and was corrected.
     - Top-level ``fill_in_flight``, ``axi_err``. Command processor unit
       test
   * - R9-8
     - The DMA's command-read ready was formed from a compare of the burst
       count, not a register.
     - low
     - The count's zero test is registered, and the request's entry bit
       only selects between two flops.
     - DMA unit test. Top-level ``urgent`` and ``isolation`` (first urgent
       read within 40 cycles of the doorbell)
   * - R10-1
     - A fill word of an ended job waits in the tile's fill queue at the
       end. The flush resets the region pointers, but the tile's copy of
       the job number still holds the ended job until the next start, so
       the word would be granted after the flush and written at offset 0
       of a region that the next job fills.
     - high
     - The flush empties both queues of the tile and holds back the grant
       of its cycle, and a word on the fill port in that cycle is dropped.
     - Scanner unit test (``port_flush_fill``), DMA unit test (``discard``
       phase, ends met with words queued at a tile), top-level
       ``fill_in_flight`` and ``abort_kinds``
   * - R10-2
     - Pops of an ended job wait in the tile's drain queue for words, and
       a pop granted three cycles before the end answers in the cycle
       after it. Left in the queue, the pops would take the first words
       that the next job's writer appends, and the late answer would
       become the first word of the engine's next burst.
     - high
     - The flush empties the drain queue. The engine ignores its tile's
       answers for four cycles after the end and takes no burst in them.
     - Scanner unit test (``port_flush_drain``), DMA unit test (write end
       sweep, an end in each cycle of a burst's drain with the next job at
       once)
   * - R10-3
     - Credits spent on words and pops that a flush drops would never
       return, so each abort would cost up to four credits of a port and
       the port would stop after a few aborts. A tile that returned them
       while the DMA also restored its count would let the DMA send more
       than the queue holds.
     - high
     - The tile returns no credit for dropped entries nor for the grant of
       the flush cycle. The DMA sets its counts to four and ignores a
       credit arriving in the end cycle. Assertions on both sides and a
       count of words and pops out per tile at the top level check it.
     - DMA unit test (``discard`` phase, the next job fills at once),
       top-level ``abort_kinds`` and ``ring_abort``
   * - R10-4
     - A register added on only one of the two paths, the cluster flush or
       the DMA's end of the job, would move the two ends of a port to
       different cycles, and the words and credits crossing in between
       would put the counts out of step.
     - medium
     - The architecture requires both in the same cycle. Both leave the
       same register of the command processor and pass two registers each,
       the cluster's input register and unit copy, and the DMA's discard
       registers. The count of words and pops out per tile in the top
       level, cleared two cycles after the command processor's flush,
       fails on any skew.
     - Every top-level test
   * - R10-5
     - The way from a pop to its word in the drain engine grows from three
       cycles to six (port register, tile queue, response register), so a
       beat holds its register about 11 cycles. With two beat registers an
       engine would drain about eight words in 11 cycles, and W from four
       tiles would fall to about 0.7 of a beat a cycle.
     - medium
     - Three beat registers in each drain engine.
     - DMA unit test (``dma_w_beats_per_cycle``)
   * - R10-6
     - The watchdog bound kept the old fill path. A slot of the DMA's fill
       queue now frees only when the credit of the fourth grant in the
       tile has sent its last word, three cycles after that grant, so a
       beat in the reorder buffer can wait 39 cycles for room, not 36. The
       terms of 1,060 and 126,600 cycles left out these three cycles, which
       the second term meets once for each of 184 tags.
     - low
     - The terms are 1,063 cycles for beats in the reorder buffer and
       127,200 cycles for a stream without a tag (691 cycles a tag). The
       longest legal stall stays below 130,000 cycles.
     - Top-level ``closure_wdog_load`` (no false end under WDOG_LIMIT
       130,000, the hung job's record within the limit and the 1,063-cycle
       term)
   * - R10-7
     - The interface lets a pop wait at the head of a tile's drain queue
       while its region is empty, but the architecture picked a burst only
       when its region held the burst's words. The pick read the writer's
       count, which counted an element when the writer took it, so up to
       three words of a picked burst could still be in the writer's word
       FIFO and port register and the wait did arise. When the writer's
       port held a word of a lower array whose region was full and lay in
       the same tile, that region's pops queued behind the waiting pop in
       the same engine, and the job stopped until the watchdog ended it.
       The configuration check did not reject the placement.
     - high
     - The count that the writer reports counts an element only once its
       word has been appended to the region. The writer's port reports
       each grant of an append, and the count register takes it in the
       next cycle. Every word of a picked burst is then in its region, so
       a pop never waits and a drain engine always moves. The final count
       still waits for the last append, so the level's last, partly filled
       word is in its region before the last burst is picked. The pick,
       the tile and the configuration check are unchanged. The summary of
       a job that ends with an error counts the elements whose words
       reached the level buffer.
     - Cluster unit test: 32 jobs of writer 0 with its segment and
       coordinate arrays in one tile and the segment region of eight lines,
       drained by a stand-in that picks bursts on the reported count, takes
       coordinate bursts first and holds each segment burst until its
       region has been full for 16 cycles, at every word offset of the
       coordinates against their burst boundaries. Each job must finish
       with both arrays exact, and the reported count must never exceed the
       words that the tile has granted. On the count of taken elements two
       of the jobs stop. The cluster asserts that a pop at the head of a tile's drain
       queue finds a word in its region (``drain_pop_has_word``). Top-level
       ``drain_tile`` (writer 1's segment and coordinate arrays in one
       tile, 32 jobs, one of which stopped before the change). Planted
       faults M170 to M172
   * - R11-1
     - Job A ends on cluster 0 in E and job B starts there in E + 1. If the
       end conditions of B were read one cycle earlier than S + 6, they
       would show the idle configuration of the flushed cluster as sinks
       done, and B would end at once with STATUS_OK. The specification
       counted "the fifth cycle after the start" from no named cycle.
     - high
     - The specification now counts from the cycle of the decision: reads
       from S + 6, which see the clusters as in S + 4, the first cycle of
       the new active copy. The RTL already read from there, with no cycle
       of margin on the cluster side, and the DMA holds the job's writes
       done low at the command processor from S + 4 as well.
     - Command processor unit test (a restart at once with no DMA writes
       and a long run, whose DMA stand-in adds no cover). It fails with a
       guard of four cycles and passes with five
   * - R11-2
     - A writer's array of 10 entries has its count final in t. If writes
       done meant only that no burst is queued, the DMA's status of t
       could say done before the tail burst exists, and the job would end
       with the tail discarded.
     - high
     - No RTL change. A write stream holds its job open from its load
       until it has its final count and has picked every beat of the
       array, and staged bursts and outstanding responses hold it too. The
       specification now says so in both documents.
     - DMA unit test (memory checked once writes done is seen, arrays
       with a partial last beat, writes done never with a burst in
       flight). Top-level ``write_bw``
   * - R11-3
     - A descriptor with SINKS = 0 in every cluster and a write stream
       enabled. If the DMA's status of the new job reached the command
       processor only after S + 6, a stale job idle and writes done would
       end the job and release its completion too early.
     - medium
     - No RTL change. The DMA counts a start that is still in its start
       registers as busy with writes not done, from S + 2, so the command
       processor sees both low from S + 4. The interface now states it.
     - Command processor unit test. Top-level ``smoke``, ``axi_err``
   * - R11-4
     - The normal pending-completion buffer holds N1 and N2, N1 aborted
       and waiting for responses. N3 gets SLVERR ahead of N1's bursts. If
       the error waited for N3's end, BREADY would stay low and N1 could
       never complete.
     - medium
     - No RTL change. The DMA takes a write error in the first cycle in
       which it reports no read error, whatever the jobs or the pending
       buffers hold, so BREADY is low only while a write error waits
       behind a read error. The interface now gives this bound.
     - DMA unit test (BREADY checked against a read error in every low
       cycle, 32 write errors behind read errors). The check fails when
       BREADY is held low for as long as any write error waits
   * - R11-5
     - The interface put the flush two cycles after the end and the start
       two cycles after it is taken, one cycle short of the architecture.
     - medium
     - Fixed in the interface, which now counts from the cycle the
       controller decides the end or start (E + 3 for flush and discard,
       S + 3 at the clusters, S + 4 at the DMA). The RTL and its latency
       assertions already matched the architecture.
     - Cluster, DMA and command processor unit tests (latency assertions).
       Top-level ``abort_kinds``, ``ring_abort``
   * - R11-6
     - The DMA takes the discard through two registers and the start
       through three, so a discard that left the command processor with
       the start or one cycle after it would reach the DMA first, and the
       job's streams would then load and run.
     - low
     - Not reachable from the command processor, which ends no job before
       S + 6. The DMA now drops a start in its start registers when the
       discard of its job overtakes it.
     - DMA unit test (discard in the cycle of the start and the cycle
       after). It fails without the change
   * - R11-7
     - The rows on write bursts at a job end said "in the cycle of the
       end", which is no longer the cycle the DMA acts in.
     - low
     - The interface rows are anchored to the DMA's discard cycle (E + 3).
     - DMA unit test (end at a pick and at a last staged beat)
   * - R11-8
     - The DMA holds one ring-entry read per class and its ready is a
       register, so the entries of one doorbell are read every second
       cycle, not in consecutive cycles as the architecture said.
     - low
     - The architecture and the interface now say every second cycle. The
       first entry's budget is unchanged.
     - Command processor unit test (doorbell moving TAIL by three).
       Top-level ``urgent`` and ``isolation`` (first urgent read within 40
       cycles of the doorbell)
   * - R12-1
     - Job A on cluster 0 ends in E with a writer's count of one array at
       c and final, and job B starts in S = E + 1 with a write stream on the
       same array. The count carries no job number and is still in the
       DMA's input register in S + 3. The specification did not say that
       anything cleared the stream's array size, next burst or final flag,
       so a stale c of 64 or more could pick B's first burst from an empty
       region, and a stale final count of 0 could end B with its array
       never written.
     - high
     - No RTL change. The writer clears its count and final flag in the
       cycle after the flush (zero from E + 4), so the input register
       holds no count of A from E + 5. A stream's array size, tail and
       final flag are held at zero while it is not active and in its load
       cycle, the discard clears it in E + 3, and its next burst is worked
       out and picked only while it is active. B's streams load in S + 5
       and take their first count in S + 6, two cycles after the input
       register last held A's count. Both documents now state the path.
     - DMA unit test (stale count phase: A counted to 0 final, 64 and 100
       elements with no stream, B started one cycle after A's discard at
       the ports on the same array, its writer holding back for 60 cycles).
       The test checks that A's final count met B's start in the input
       register, that B's stream holds no count and picks no burst before
       its writer appends, and that B's writes are done only after its
       final count. On a copy of the DMA whose count input was three
       registers longer the test failed in every pass, and with two it
       passed, which is the margin of two cycles
   * - R12-2
     - The claim that every pop finds its word rests on placement rules
       that the configuration check does not test: a write stream whose
       source region is not its array's, two enabled streams on one array
       or two arrays in one output region, an array that can outgrow its
       region with no stream, or a stream of a disabled writer. The region
       fills, the writer's port blocks its other arrays, and the job stops
       until the watchdog ends it.
     - medium
     - The configuration check now enforces the rules with codes 16 to 19
       (*Finback-SpTA interface*, "Configuration checks"): a write stream
       whose source is not the location of the array it names, two enabled
       streams on one array, two used arrays in one OUTPUT region, and an
       array that can outgrow its region with no enabled stream. The walk
       checks them at the steps of its write streams, regions and writer
       arrays, with the named array's location fetched a step ahead, so the
       findings are still final in W + 42. A stream that names a disabled
       writer, or an array that its writer's mode does not write, also fails
       check 16 (R14-6). The testbench's hung job placed writer 0's
       values in writer 1's value region, so the check rejected it, and it
       now gives them an output region of one line.
     - Cluster unit test (each code with its indices and the codes that
       win over it, and legal placements of the inner-product, gathered
       SpMM and SDDMM mappings). Top-level ``cfg_wr_region``,
       ``cfg_wr_two_streams``, ``cfg_wr_shared_region`` and
       ``cfg_wr_no_drain``
   * - R12-3
     - The specification did not say when the final flag rises or which
       path it takes. If it reached the pick by a shorter path than the
       count, a short last burst could be picked on a size without its
       last word.
     - medium
     - No RTL change. The final flag is a bit of the reported count, set
       with done once every word FIFO is empty, no partly filled word is
       left and the port holds no append, so it rises in g + 2 at the
       earliest for a last grant in g, one cycle after that grant's count.
       It passes the DMA's input register and the stream's array-size
       register with the count. The architecture now says so.
     - Writer assertion ``final_count_exact`` (the reported count equals
       the element count whenever done is set) in the cluster unit test
       and every top-level test. Cluster unit test (two-array drain test,
       arrays exact at every word offset)
   * - R12-4
     - How many pops the last beat of an array takes was not specified. An
       engine that popped a whole beat would wait for ever on a one-entry
       array of 32-bit segments.
     - low
     - No RTL change. A burst pops exactly the words of its beats, and the
       last beat ceil(b / 8) words for b bytes of the array in it. Its
       bytes past the array are strobed off and driven as zero. Both
       documents now say so.
     - DMA unit test (stale count phase, a one-entry 32-bit segment array;
       arrays checked byte by byte, no byte past an array written)
   * - R12-5
     - The drain text said that a level's end is not delayed, that the last
       burst is picked only on the final count, and that a coordinate
       burst holds 32 words. A whole last burst is picked on the count, a
       short last burst can queue behind a later whole burst, and an
       unaligned first burst holds fewer words.
     - low
     - Wording corrected in the architecture. The reported count delays
       every burst, the last included, by the word's time in the writer.
     - None. Wording only
   * - R12-6
     - For a status other than STATUS_OK the summary's counts were given
       "when the job ended", which names no cycle, and the counts can
       differ by a few words between cycles.
     - low
     - No RTL change. The command processor captures the reported counts
       of E - 1 in the end cycle E, which cover the appends granted by
       E - 2. The interface now names these cycles.
     - None. The capture was read in the RTL of the job controller
   * - R12-7
     - The writer's word FIFO was described as "a FIFO of two words",
       which could be read as one FIFO for all arrays.
     - low
     - Each array has its own FIFO of two words, as in the RTL. Wording
       corrected.
     - None. Wording only
   * - R12-8
     - The pick excludes a stream for the cycle after its pick, but the
       specification did not say when the burst state and the next-burst
       register are written. The tile's grant bound was given as "within
       eight cycles" in one place and "every nine cycles" in another.
     - low
     - No RTL change. A pick in p writes the address and picked beats at
       the end of p and the next burst at the end of p + 1, so one cycle
       of exclusion is enough. A tile client that stays eligible waits at
       most eight cycles and is granted at least once in nine, now stated
       once in the interface.
     - DMA unit test (one stream alone, bursts picked back to back and
       checked by address and size)
   * - R12-9
     - The ID register's new release field did not say which bits identify
       the block or what a major or minor release means to software.
     - low
     - The interface says that bits [31:16] identify the block, that a
       new major release changes what software sees incompatibly and that
       a minor one only adds to it.
     - None. Documentation only
   * - R13-1
     - A stream without stops (``a b D``) was neither allowed nor forbidden.
       The repeater's reference, the dropper's outer input, the value unit,
       the intersect unit, the scanner, the writer and the gather front end
       took it as it came, and a reducer made one from ``a S0 b S0 D``.
       The reducer's input, the repeater's signal, the dropper's inner input
       and the merge-accumulator reported SERR_STOP, and the output
       assertions of most primitives failed even on a legal ``v D``.
     - medium
     - A stream without stops holds exactly one DATA or EMPTY token, and
       ``D`` alone is an empty stream. Two or more elements are SERR_STOP,
       reported when the done arrives, and a reducer reports it in place of
       the done of such an output. Every input counts its elements before
       its first stop, and the output assertions accept ``v D`` and reject
       ``a b D``.
     - Unit tests of the primitives, the scanner and writer, the intersect
       unit, the merge-accumulator and the cluster (gather input)

The reviews found these parts sound: the crossbar port counts against the
unit counts, the fit of the promised kernel mappings, the reorder buffer
size against 400 cycles of latency, the dense-mode merge buffer, the ring hop
arithmetic, and the absence of any reconvergent fork in the mappings whose
buffering grows with the data.

Bitvector levels
================

The specification of bitvector levels was reviewed from the requirements and
the plan of the feature alone, before their RTL was written, by working the
cases below through the scanner, the writer and the DMA.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 33 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - BV1
     - Element-wise add written as bitvector, DIM 256, 8 rows. The writer
       reports 32 mask words, and the unchanged DMA sizes the array at 4
       bytes an entry, so it writes 128 of 256 bytes and ends with
       STATUS_OK. A larger output never fills a burst and times out, and
       the region-size check passes a CRD_CAP twice too large.
     - high
     - The mask array is counted in 32-bit entries, two a word, in
       CRD_CAP, in the reported count and in the summary, so the DMA and
       the check are unchanged.
     - scanner unit test (writer counts), top-level ``bv_ewise_add``
   * - BV2
     - DIM 512, 16 set bits two a word. A scanner that reads only up to
       the word of the last set bit serializes its reads on the tile's
       three-cycle latency, word k granted at c + 4k, about 0.53
       coordinates a cycle against 0.9.
     - high
     - Reads run ahead within the fiber's own words up to the line's room,
       never past its last word. Words past the last set bit are dropped.
     - scanner unit test (``scanner_bv_rate_512``,
       ``scanner_bv_rate_4096``)
   * - BV3
     - DIM 65,536, one nonzero. Each of the 1,024 mask words needs an
       append and a drain read on one single-port tile, 2,048 accesses, so
       one word a cycle is out of reach.
     - medium
     - The writer's rate is one mask word every two cycles while its
       region drains, as for other output arrays.
     - scanner unit test (``writer_bv_drain_rate``), top-level
       ``bv_ewise_add``
   * - BV4
     - Segments and mask in one tile, a second reader streaming, one set
       bit a word. 4.5 grants for every 4 words give 0.44 words a cycle
       against a target of 0.5, the port's share.
     - medium
     - The target placement has the segments in another tile, and the
       target is 0.45 words a cycle.
     - scanner unit test (``scanner_bv_sparse_rate``)
   * - BV5
     - A mask with fewer set bits than its segment pair. Codes 1 to 7 of
       ``err_info`` are taken, so the case has no code of its own without a
       new field.
     - low
     - Reported as SERR_REGION, which the interface names for this case.
     - scanner unit test (errors), top-level ``bv_errors``

The written specification was then reviewed from the requirements and the
changed interface and architecture alone. Its findings and their answers
are below.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 33 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - BV6
     - Writer rates measured with a second reader on the mask tile. Zero
       words at DIM 65,536 get one grant in two, 0.5 against 1, and once the
       drain takes a burst the writer, drain and reader get one grant in
       three, 0.33 against 0.5.
     - high
     - The writer's rates are measured with no other client on its tile.
       One word a cycle is stated for the first 32 words of a level only,
       and the draining rate for the writer and drain alone.
     - scanner unit test (``writer_bv_zero_rate``,
       ``writer_bv_drain_rate``)
   * - BV7
     - DIM 128, one set bit in word 0 of each fiber. Word 1 is read ahead
       and dropped, so a fiber costs two grants for one useful word, 0.25
       emitted words a cycle.
     - medium
     - Words are counted as words read, and the row takes fibers whose last
       set bit lies in their last word.
     - scanner unit test (``scanner_bv_sparse_rate``)
   * - BV8
     - An all-ones fiber at DIM 1 gives one coordinate and an S0 in two
       cycles, 0.5 against 1.
     - medium
     - The row names DIM 4,096 and counts tokens, 4,097 in 4,097 cycles.
     - scanner unit test (``scanner_bv_ones_rate``)
   * - BV9
     - BV_VALUE with 16-bit values in the mask tile, n = 16: 12 grants in
       24 cycles give 0.67 coordinates a cycle, and a fill still running on
       the tile gives the same.
     - medium
     - The conditions of the scanner's rate (fills finished, no writer or
       drain on the tiles, VAL in a third tile for BV_VALUE) are stated
       with the rates.
     - scanner unit test (rate cases)
   * - BV10
     - A scanner that starts the next fiber's word reads only at the S0
       pays the product, a grant and the read latency, about 5 cycles a
       fiber, 16/22 = 0.73.
     - medium
     - Once the read of a fiber's last word is issued, the read stage moves
       to the next fiber's base from the pair fetched ahead.
     - scanner unit test (``scanner_bv_rate_512``)
   * - BV11
     - A mask writer with WRITE_DENSE was both a reserved value (check 11)
       and case 1 of the bitvector check, so two designs report different
       codes.
     - medium
     - The writer's CTRL row names check 20 only.
     - cluster unit test (configuration check)
   * - BV12
     - A mask writer fed ``c D`` or ``c S1 D``: the bit stays in the word
       register, no segment entry closes the fiber, and the job ends OK with
       an unpredictable summary.
     - medium
     - A stop above S0 or done after a coordinate of an open mask fiber is
       SERR_STOP.
     - scanner unit test (writer errors)
   * - BV13
     - The configuration walk had no step for the bitvector check, so its
       order against other codes was open.
     - low
     - Check 20 is taken at the scanner steps 17 + u and the writer steps w.
     - cluster unit test (configuration check)
   * - BV14
     - A fiber whose unneeded trailing words lie past its region: one
       sentence made it SERR_REGION, another STATUS_OK.
     - low
     - Only a word still needed is SERR_REGION, in the interface's error
       table.
     - scanner unit test (region edge)
   * - BV15
     - DIM 64, fiber {5}: a count sampled before the last word's bit is
       emitted flags a good fiber.
     - low
     - The count is taken after the bits of word W - 1 have left.
     - scanner unit test (bit 63 of the last word)
   * - BV16
     - The kernel mappings named the mode as the only change, and an idle
       DIM of 0 fails check 20.
     - low
     - The mappings set DIM as well.
     - top-level ``bv_ewise_mul``
   * - BV17
     - Writer CTRL bit 4 was ignored in release 1.0, so a stray bit now
       changes a job.
     - low
     - Software must write unlisted bits as 0, stated with the register
       rules.
     - none, a rule for software
   * - BV18
     - The largest job shapes and the watchdog limit did not cover mask
       arrays and long runs of empty words.
     - low
     - Both sections now give the bitvector case.
     - none, arithmetic in the architecture

Stream tables and write placement
=================================

The registered readies, the register slices at the DMA's command read
inputs, the stream tables copied into the DMA at job start, checks 16 to 19
and the rule for streams without stops were reviewed after their RTL was
merged. Each case below was worked through the RTL, and the cycle counts
were measured in the DMA unit test.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 33 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R14-1
     - A value unit with BF16 a and INT32 b reports SERR_TYPE at once, and
       the job ends in S + 6 with most table entries not loaded. The
       architecture kept the job busy until the last entry of every cluster
       was loaded, so by the text the job never completes.
     - high
     - The RTL ends the copy on the discard. The architecture now counts
       the job busy until the last entry is loaded or the job is discarded.
     - DMA unit test (table copy, a discard after six entries)
   * - R14-2
     - A job without sinks was said to end in S + 6, but its writes are not
       done before its tables are copied.
     - medium
     - The job ends in S + 24 at the earliest, given in the job life cycle
       and the round trips of the unit boundaries.
     - DMA unit test (``dma_writes_done_after_start``, 22 cycles from the
       DMA's port)
   * - R14-3
     - The count path gave a load in E + 6 and a first count in E + 7 for
       a job started in E + 1, from before the table copy.
     - medium
     - Write stream s loads at the end of E + 7 + s and takes its first
       count in E + 8 + s, which leaves three cycles of margin or more.
     - DMA unit test (table copy, entry s loaded five cycles after the
       start at the port)
   * - R14-4
     - The write stream entry of the table port was described with 57
       bits against a 58-bit field.
     - medium
     - The missing bit is the stream's enable. The element size is not in
       the table, because it comes with the writer's array count, and the
       architecture says so.
     - none, a field list
   * - R14-5
     - A doorbell that moves UQ_TAIL by three while the loader is busy and
       a second one two cycles later. Each queued entry read is taken into
       AR only when the address ahead is accepted, so waits of three cycles
       on every address put the second doorbell's read in B + 15, beyond
       the bound of B + 10 and one presented address. With waits of one
       cycle it is B + 9.
     - medium
     - The interface bound adds the waits of up to three urgent entry reads
       queued ahead and of one address after each. The RTL is unchanged,
       since a deeper entry register would not remove the waits.
     - DMA unit test (``dma_entry_queue_wait0`` to ``wait3``, accepted
       addresses two, two, three and four cycles apart)
   * - R14-6
     - A write stream that names an array its writer does not write, or a
       stream of a disabled writer, passed checks 16 to 19 and ended OK or
       at the watchdog.
     - medium
     - Check 16 also requires the named writer to be enabled and its mode
       to write the array, decoded from CTRL at the step that fetches the
       array's location. The reference model's check 16 does the same.
     - Cluster unit test (configuration check). Top-level
       ``cfg_wr_disabled_writer`` and ``cfg_wr_writer_mode``
   * - R14-7
     - The urgent budget said step 4 finds a tag, which is now step 5.
     - low
     - Step 5.
     - none, text
   * - R14-8
     - The walk's side-by-side choice named codes 15 to 19 and left out
       the bitvector check.
     - low
     - Codes 15 to 20.
     - none, text
   * - R14-9
     - ``RREADY`` and ``BREADY`` were said to be high from reset, but they
       are registers that rise after the third edge from the rise of
       ``rst_ni``.
     - low
     - The interface and the test plan give the third edge. The top-level
       testbench checked the readies one edge early and now checks them
       from the fourth edge.
     - top-level ``regs``, and the reset check of every top-level test
   * - R14-10
     - A gather row was said to wait at most 16 cycles after the start for
       its stream's entry, but stream 15 loads at the end of C + 20.
     - low
     - The architecture gives C + 20.
     - DMA unit test (``dma_table_last_load``)
   * - R14-11
     - A stream ``c D`` into a coordinate writer without ``mask`` stores
       crd [c] with seg [0] only and ends OK, while a mask writer reports
       SERR_STOP. The interface did not give the first outcome.
     - low
     - The interface states it. The writer is unchanged.
     - scanner unit test (``writer_scalar_crd``, ``writer_scalar_crd_val``)

Write pick
==========

The write pick was redesigned for the clock with registered requests, a
written count in two parts with registered carries, and log-depth arbiters.
Its specification was reviewed from the requirements, the architecture and
the interface alone while its RTL was written, and each case below was
then checked against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 33 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - WP1
     - The hold and reset value of the total less two bursts were not
       given. Held at zero, a stream loaded at the end of L has count 0,
       total 0 and total less two bursts 0 in L + 1, so the rest reads as
       long and an 8-beat burst of a one-entry array is picked in L + 2
       with none of its words in the region. Its pops block the tile's
       drain and the job hangs until the watchdog.
     - high
     - The architecture gives -16 as the reset and hold value, whenever
       the array size is held at zero. The RTL was written so.
     - DMA unit test (a new job's stream with no count, checked every
       cycle for a ready burst), assertions ``total_less_follows`` on every
       cycle from reset and ``pick_within_count`` on every pick of every
       test
   * - WP2
     - The rule that formed the total less two bursts named a rounding
       adder that was not described. Built in bytes, or with -16 in place
       of the round bit alone, it gives a long rest for a 2,048-byte
       array at a count of 60 or for a final 68-byte array, and a burst is
       picked past the count.
     - medium
     - The architecture gives floor(b / 32) + r and floor(b / 32) + r - 16
       with the same carry-in r, in 31-bit two's complement. The RTL adds
       the constant -16, or -15 for r = 1, to the same operand.
     - DMA unit test (arrays of every element size, short last bursts),
       assertion ``pick_within_count``
   * - WP3
     - "Stream tables" still said that the arbiters grant one burst a
       cycle over all 32 write streams and that a stream can be granted
       from the cycle after its load. A write stream is first picked in
       L + 3.
     - low
     - The sentence is limited to read streams, and the first pick of a
       write stream in L + 3 is given.
     - none, text
   * - WP4
     - The pick latency of the write path and the p + 2 step of the pick
       timing left out the wait of the class rule, which blocks a ready
       stream for p + 3 when another stream of its class requests in p + 2.
     - low
     - Both name the class rule and the round-robin wait.
     - DMA unit test (``dma_w_beats_per_cycle`` and the rates at 100 and
       400 cycles of response latency)

Clock work
==========

After the write pick's review, its counts and addresses were cut into
chunks, the read engine was given a fill pick a cycle ahead of its grant
with prefix-OR round robins, the DMA's port registers into the clusters
were held in the complement of their ports, and the writer's capacity check
was registered. These changes were reviewed from the requirements, the
architecture and the interface alone, after their RTL was written, and each
case below was then checked against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 7 33 9 33 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - CK1
     - A normal fill pick held for a tag while its stream's job ends and
       is discarded. Without a rule that drops it, the pick is granted when
       a tag frees and issues a read of the ended job after its discard.
     - high
     - The RTL drops a held pick whose stream is purged in that cycle and
       leaves a discarded stream out of the pick. The architecture now
       states both.
     - No directed test. The assertion ``pick_still_wants`` holds in every
       DMA unit and top-level run
   * - CK2
     - Entry to the fill pick was not defined. A stream at its 16 tags, or
       an urgent stream whose class cannot take a tag, could hold the pick
       and block every normal fill.
     - medium
     - The RTL lets a stream ask only below 16 tags and an urgent stream
       only while its class can take a fill tag, and picks a held urgent
       pick again when its class cannot. The architecture now states it.
     - No directed test. ``isolation`` and ``reads_64`` run with the
       classes at their caps
   * - CK3
     - The round robin's pointer moves one past each new pick, so a normal
       pick that an urgent request replaces loses its turn. An urgent
       stream that asks in step with one normal stream's picks can keep
       that stream from a grant.
     - medium
     - Not fixed. The pointer should move on a grant only. Listed in the
       README's known issues.
     - none
   * - CK4
     - The reset value of the complemented port registers was not given. A
       register cleared to zero would show valid and ready high at the
       cluster pins in reset.
     - medium
     - The registers reset to all ones, so the ports read zero. The
       architecture now says so.
     - top-level ``reset``, ``make gl-reset``
   * - CK5
     - The reason given for the complemented registers applies to other
       cluster pins (tile credits and drain responses, the table port,
       writer counts, status), which still leave their registers through an
       inverter.
     - low
     - Not changed. No pair between top-level units is negative in
       ``make synth``, and the README lists the remaining inverters.
     - ``make synth`` crossing report
   * - CK6
     - A capacity check read as "count at capacity" lets a mask word, which
       adds two entries, pass a capacity of 1 or 3 and write past its
       array.
     - medium
     - The RTL checks mask words with the halves of the count and the
       capacity, as before the change. The architecture now says so.
     - scanner unit test (``writer_mask_overflow``,
       ``writer_mask_overflow_odd_cap``)
   * - CK7
     - "Fiber end" said that a bitvector fiber's read-ahead words are
       dropped, and the rates said that they leave one a cycle. A fiber
       whose 16 set bits all lie in its first word at DIM 512 then emits
       16 coordinates in about 20 cycles.
     - medium
     - The text now says one a cycle in both places. The stated bitvector
       rates are for fibers with set bits in every word, which this case
       is not, and the cost is listed in the README's known issues.
     - none
   * - CK8
     - "A fill reaches AR one cycle after its stream asks" was ambiguous
       after the added pick cycle, and the gather path's latency grew by
       one cycle.
     - low
     - Not reworded. The fill latency figures of the test plan are
       measured on this RTL.
     - DMA unit test, top-level ``gather_measure``
