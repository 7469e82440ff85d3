========================
Minden-LLC Design Review
========================

1 Method
========

The architecture plan was reviewed before any design work, against the
requirements and the plan alone. The review worked concrete cases through the
plan step by step (operations meeting on the same state, full queues, errors
and resets in mid-operation, mode changes), recomputed its budgets, and kept
only faults that a case could show. A second reading of the corrected plan
found six more. All fixes below are part of the design. Later work that
changes the architecture is reviewed in the same way and adds its rows here.
Rows 28 to 31 come from the review of the allocation path, in which a
full-line allocation completes in its own lookup and a write-back frees its
MSHR at its last W beat. Rows 32 to 40 come from a second review of that path,
made against the requirements and the plan alone. Rows 41 to 45 come from the
review of the write-slot table grown to 64 slots, made against the
architecture change alone. Rows 46 to 53 come from the S4 split, in which S4
registers its outcome and S5 applies it to the slot pool and the in-flight
table. The reviewer worked same-line back-to-back requests, a replay meeting
its own line's S5 allocation, a maintenance hold, a full in-flight table, a
read of a bypassed line whose MSHR frees and is reallocated, and reads one and
two cycles behind a poison clear through the new timing, and found two (rows
46 and 53). Rows 47 to 51 record the hazards that the split itself brings and
the two read cases, with the tests that cover them, and row 52 a fault found
by the first top-level run. Rows 54 to 58 come from the review of the
read-miss MSHR life, in which the entry closes with its last fill beat, the
line is written into the array ahead of the fill-done fix-up and the entry
frees at the fix-up's S5, and from a top-level race test run beside it. Row 59
is a fault found by a top-level test of the region remap, and rows 60 to 63
come from the review of its fix, in which a remap over a poisoned line is
refused. Rows 64 to 72 come from the review of the port timing split at the
unit boundaries and of the memory ports' response check. Rows 73 to 81 come
from the review of the stream prefetcher, made against the requirements and
the plan alone. The reviewer worked a prefetch and a demand of one line in
every order and distance, poisoned and fully protected sets, full MSHRs with
parked requests, the FIFO time-out under critical hits, PART_EN and mask
commits while a stream issues, remaps and resets mid-stream, fill errors with
merged reads, the stash region with and without its disable bit, and the
coverage budget, which a small cycle model of the plan's rules recomputed.
Row 82 is a disagreement between the specification and the release design
that a unit test of the prefetcher found, and row 83 a budget statement that
the coverage test's pinned stream disproved. Rows 84 and 85 come from the
review of the router's ready registers, each a kept copy of a skid register's
empty flag, made against the requirements and the plan alone. The reviewer
worked reset and a random start state, a request into a free stage and into
a busy one, back-to-back requests without a grant, and a read lane whose full
skid wins the arbiter, and found no fault in the design.

2 Findings
==========

Each row gives the failing case, its severity, the fix or the reason for none,
and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 38 12 30 16

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A partial store hit is still in its read-modify-write when a second
       store to the same word passes S4, since write hits were not tracked.
       The second store reads the old word and overwrites the first store's
       bytes after the first B was sent. A read hit, or a victim read with a
       one-way mask, in the same window sees stale data.
     - Data corruption
     - Every hit, read or write, holds an in-flight entry until its array
       operation completes. Requests to the line replay against it, and its
       way is never a victim.
     - top_byte_merge, core_lookup
   * - 2
     - An 8-byte store hit writes a whole 288-bit row, because the macros have
       no write mask, and overwrites the other three words of the beat.
     - Data corruption
     - A store that does not cover a whole beat is a read-modify-write of that
       beat.
     - top_partial_store, core_darray
   * - 3
     - The operation whose row read falls in the cycle of an S5 row write does
       not see that write. It later writes the whole row back, restoring an
       old stash reader count and dropping an RRPV update.
     - Protection broken
     - S5 row writes are forwarded to all younger operations of the set in S1
       to S4, including the one that reads in the write cycle.
     - core_lookup (forwarding at every distance), top_same_set
   * - 4
     - With every MSHR busy, a replayed miss loses each freed MSHR to a newer
       miss that reaches S4 first, and starves. Aged requests that cannot
       proceed take every slot ahead of critical hits until the MSHRs drain.
     - Progress bound and critical latency broken
     - Requests that wait for a resource park and are woken oldest first.
       Aged priority goes only to requests that can proceed.
     - top_mshr_full, core_lookup
   * - 5
     - An NPU read merged into a partial stash's fill, or a stash merged into
       an NPU fill, never decrements the reader count, so the line holds a
       protected way until its maximum age.
     - Stash target missed
     - Each read of another partition serialized after the stash decrements
       the count, merged reads when the fill completes. A stash merged into
       another partition's fill is left unprotected.
     - top_stash_inflight (both orders), core_lookup (merged reads applied
       at fill done), make formal-victim (reader-count rules)
   * - 6
     - A dirty line with an uncorrectable error is evicted. The bad data is
       written to memory, and a later refetch returns it with OKAY.
     - Silent data corruption
     - Each slice keeps a poison table of uncorrectable dirty lines that left
       the array. Their reads return SLVERR until a full-line write.
     - writeback_ecc, mshr_poison, top_ecc_dirty_victim, top_ecc_poison_full
   * - 7
     - A 4-byte store hits a clean line whose word has a double-bit error.
       Poisoning the word and marking the line dirty destroys data that
       memory still holds.
     - Data corruption
     - On a clean line the store becomes an allocating miss that merges with
       a refetch. It takes the read's refetch fix-up, which carries the
       store's bytes into the MSHR, and it checks every beat it does not
       write whole, also one it does not touch. Only dirty lines are
       poisoned.
     - top_ecc_clean_store, core_darray
   * - 8
     - A read hit finds a clean-line double-bit error two cycles after S5,
       while a full-line write to the line has already passed S4.
       Invalidating the line loses the write, and re-executing the read after
       it breaks the serialization order.
     - Data corruption or order broken
     - The in-flight entry keeps the line busy, and a fix-up operation turns
       the read into a refetch in its original place.
     - top_ecc_clean_read, top_ecc_refetch_race (write 1 to 4 cycles behind
       the read at the slice, with a read merging behind), core_darray
   * - 9
     - The victim rule let a partition evict lines of a partition whose mask
       no longer held the way. After partitioning is turned on or a mask
       shrinks, the gaining partition evicts the other's dirty lines.
     - Isolation breach
     - A victim must be invalid or owned by the requester. A reclaim walk
       clean-invalidates lines outside their owner's mask once requests
       admitted under the old settings have drained.
     - core_lookup (victim rule), regfile_full (reclaim start),
       top_reclaim_mask, top_reclaim_part_en
   * - 10
     - Non-secure APB reads of another partition's counters and of the error
       log return live values.
     - Isolation breach
     - Reads of counters, error log, poison table and partition tables are
       secure only (PSLVERR, zero data).
     - top_apb_secure, regfile_full
   * - 11
     - Tag writes into single-port per-way RAMs take lookup slots, so
       allocations and dirty updates cost two slots, and a slice with a
       pinned stash stream saturates at a third of a line per cycle.
     - Throughput
     - Tag and state are one-read one-write row arrays, written only in S5,
       so no write takes a lookup slot.
     - top_stash_rate, whose stream alone reaches the port's 0.5 line per
       cycle. The test fails on its phase with the NPU reading, at 0.333 line
       per cycle (finding 37).
   * - 12
     - The MSHR count covered read misses only. Write misses with dirty
       victims also hold an MSHR until the write-back's B, so a full read and
       write miss load needs about 37 of the 32.
     - Throughput limit
     - No change to the count, which the requirements set. Misses park while
       hits keep their slots, and the limit is measured and documented.
     - top_mshr_full (critical hits with all MSHRs busy), top_lat_loaded_miss
       (critical hits at 60 % load over twice the capacity),
       top_alloc_miss_rate (sustained miss rate of one slice, printed against
       the budget and listed as a known issue)
   * - 13
     - Promotion at exactly 64 cycles leaves no margin when several requests
       and injected operations age in the same cycle, so one of them waits
       beyond 64.
     - Bulk wait bound missed
     - The aging threshold sits below 64 by a margin that covers all other
       operations that can age in the same window.
     - core_sched, top_sched_wait
   * - 14
     - Region match, priority, hash, credit check, arbitration and crossbar
       fan-out in one router cycle take about 2.55 ns of the 2.604 ns clock.
     - Timing not closable
     - Region decode and hash run in the router's per-port input stage during
       the port adapter's second cycle. The crossbar only arbitrates and
       moves.
     - make synth (the router's paths meet the clock)
   * - 15
     - At 64 sets each per-way tag RAM is under 4,096 bits, so the layout
       build puts about 80,000 cells of tag flops in each slice.
     - Area and flow
     - Tag and state row arrays exceed 4,096 bits at both sizes and map to
       macros.
     - top_ecc_inject_paths_layout and top_ecc_inject_paths (the tag and
       state rows of both builds are reached in their macro models)
   * - 16
     - A critical hit issued behind a miss with the same ID waits for that
       miss, so the 48-cycle maximum cannot hold for it.
     - Minor, target definition
     - Hit latency is measured per transaction, and the latency tests give
       each outstanding critical read its own ID.
     - top_lat_loaded
   * - 17
     - Each slice pair had its own memory port, so remapping a region moved
       its addresses to another LPDDR controller, and reads then returned
       another memory's data.
     - Data corruption
     - The memory port is a fixed function of the address, and a memory
       crossbar connects each slice to all memory ports.
     - top_random_full (a memory per port), mem_port
   * - 18
     - The remap sequence cleaned only the old range of the region. Lines
       newly covered by the region stayed dirty in their old slice while
       requests went to the new one.
     - Data corruption
     - The remap clean-invalidates both the old and the new range in every
       slice.
     - top_remap_dirty
   * - 19
     - A no-allocate write could reach memory behind an older write-back of
       the same line with another ID, and the memory may commit writes of
       different IDs in either order.
     - Data corruption
     - A memory operation of a line waits for the B of all earlier memory
       writes of that line.
     - top_wb_order, slice
   * - 20
     - A fill error discarded the bytes of merged writes that had already
       been acknowledged.
     - Data loss
     - The merged bytes are written to memory with their byte enables, and a
       failure of that write is reported as lost data.
     - top_fill_error, mshr
   * - 21
     - The remap hold stopped new requests at the router input stage, of
       which each port had one. A held request there blocked a write admitted
       before the hold whose W beats came late, and the drain never ended.
     - Deadlock
     - The hold is applied at AXI acceptance of AR and AW, so each request
       admitted earlier drains.
     - top_remap_hold
   * - 22
     - A bulk request waiting for a credit in the port's shared router input
       stage blocked critical hits from the same port.
     - Critical latency missed
     - Each latency class has its own queue from burst splitting through the
       router.
     - top_class_queues
   * - 23
     - The aging sweep offers one operation per set as fast as the scheduler
       takes them. Under load its aged operations fill the eight injected
       slots, fill-done fix-ups wait for a slot, and the MSHRs they would
       free stay held.
     - Throughput
     - The sweep keeps at most two operations in the scheduler and regains a
       credit when one of them leaves S4, so it never holds more than two
       injected slots.
     - sweep (credit bound with a stalled scheduler)
   * - 24
     - An epoch boundary arrives while the sweep of the partition's previous
       boundary is half done. Restarting the pass ages the visited sets
       twice, and dropping the boundary leaves the others a boundary short.
     - Protection broken
     - Boundaries wait in a count per partition (saturating at 15, the
       largest age), and each pass takes one waiting boundary of every
       partition, so every set is aged once per boundary.
     - sweep (second boundary during a pass, 20 boundaries while stalled)
   * - 25
     - A stash stream keeps the slice's issue busy with stashes that park for
       an MSHR and retry. Fill-done fix-ups, injected at the lowest priority,
       then issue only once aged, every MSHR is held that much longer, and
       the lowest-index fix-up pick of the MSHR file left high entries
       waiting for tens of thousands of cycles.
     - Throughput and progress bound
     - Fix-ups issue after critical requests and ahead of the real-time and
       bulk classes, and the MSHR file picks its next fix-up in round robin.
     - core_sched (fix-up between the classes), top_stash_rate,
       top_stash_target (MSHR free bound)
   * - 26
     - A bit flips in an MSHR line buffer row while its line waits there.
       The fill data or merged store bytes reach a reader with OKAY, or the
       line is written into the array with fresh check bits, so the error
       is never seen.
     - Silent data corruption
     - The merged-write row and the fill beats carry SECDED per 64-bit word.
       A reader of an uncorrectable word gets SLVERR, a fill that finds one
       takes the fill-error path, and a row sent to memory poisons its line.
     - mshr_buffer_ecc, top_ecc_inject_paths (rows reachable)
   * - 27
     - A partial store merges into a row word that holds a double error.
       Encoding the merged word afresh gives it valid check bits, and the
       damaged bytes pass as good data.
     - Silent data corruption
     - The word keeps its data as read and is written with two check bits
       inverted, unless the store covers the whole word.
     - mshr_buffer_ecc
   * - 28
     - A dirty victim with a double-bit error that nothing has read yet is
       replaced by a full-line allocation. A read of the victim's line is
       serialized as a miss before the read-out finds the error, its fill
       waits for the write-back's B, and it then returns the bad data from
       memory with OKAY.
     - Silent data corruption
     - A write keeps its poison flag until its B. A fill takes the flag of
       the newest earlier write of its line, and a fill with the flag set,
       or whose line is in the poison table when it returns, answers SLVERR
       and does not allocate.
     - top_alloc_poison_victim (read of the victim line 0 to 3 cycles
       behind the allocation)
   * - 29
     - With the table of lines awaiting B full, write-back 1 of a line stays
       in its victim-buffer entry. The line is allocated again by a
       full-line write without a fill and written back again, write-back 2
       goes out under another ID, and the memory completes it first, so the
       older data is left in memory.
     - Lost write
     - A memory read or write of a line waits for every earlier write of the
       line, in a victim-buffer entry or in the table, and the writes of one
       line are issued oldest first.
     - top_alloc_wb_order (back to back, with the table full and with the
       memory W channel held back)
   * - 30
     - MSHRs now free at the last W beat, so a walk that waits only for the
       busy MSHRs ends, and a remap goes live, while its write-backs still
       wait for B. A read through the new mapping then reaches memory ahead
       of the write. Waiting for the table to empty instead never ends under
       a stash stream.
     - Stale data after remap, walk hang
     - At its drain point a walk takes a snapshot of the occupied
       victim-buffer entries and table slots and ends when each of those
       writes has had its B.
     - top_alloc_remap_b (remap with B held back, then a read through the
       new mapping), top_alloc_clean_stream (clean by range under an ISP
       stash stream ends), top_maint_walk_end (walks end within 3 x T_mem of
       their last visit under write-back traffic with slow B)
   * - 31
     - The pinned stash stream with the NPU reading behind uses every lookup
       slot of the slice, so aging-sweep visits, scrubs and replays push it
       below 0.5 line per cycle. The memory-port W channel is not a limit,
       because the write-backs spread over the four ports by the address
       function.
     - Throughput margin
     - None. The budget is stated (Microarchitecture section 9.4), and the
       rate is measured with the stream alone and with the NPU reading.
     - top_stash_rate (both phases)
   * - 32
     - Every write slot waits for its B, so the dirty victim of a partial
       write's allocation stays in its MSHR's victim-buffer entry. A clean by
       range over the written line takes its snapshot while the fill is
       outstanding. The fill fails, the merged bytes enter the victim-buffer
       entry after the snapshot and leave for memory, and the MSHR frees at
       the last W beat, so the walk ends, and a remap goes live, before the
       bytes are in memory.
     - Data corruption
     - The snapshot also marks every MSHR in use, and each write that such
       an MSHR hands over later is followed into its slot until its B. The
       MSHR of a failed fill stays active and closed, so requests of the
       line park on it, until its merged bytes have left the slice, and a
       later fill of the line then waits for the write in its slot. Bound
       checkers assert both rules.
     - top_alloc_fill_error_walk, mshr (fill-error write handed over after
       the snapshot)
   * - 33
     - A replace with a dirty victim on one bank pair and a victim read from
       the MSHR file on the other would return two victims in one cycle,
       and the victim buffer has one write port.
     - Lost write
     - None in the RTL, which never issues the two in one cycle. The rule is
       stated (Microarchitecture section 5.6), and bound checkers assert at
       most one victim return and one victim-buffer write per cycle.
     - top_alloc_victim_pairs, slice
   * - 34
     - The order in which waiting writes take free write slots was not
       stated, and the slots were granted round robin over the
       victim-buffer entries. Under a stash stream at slot capacity, a
       write that a walk waits for can lose free slots to newer
       write-backs, and the walk's wait has no bound.
     - Walk hang
     - Waiting writes take slots oldest first through an age matrix, so at
       most 31 writes are ahead of a write and its slot wait fits the
       completion bound. A checker asserts the order.
     - top_alloc_slot_order, mshr
   * - 35
     - A write slot is held from AW issue to B, at least 64 cycles at the
       DRAM model's latency, so 0.5 write-back per cycle needs all 32 slots
       with no margin. Any extra cycle lowers the stash rate and holds back
       the ISP's W channel, and writes waiting for a slot keep their MSHRs,
       so misses can park.
     - Throughput
     - Not fixed. Slots per memory port need a slot table, IDs and a walk
       snapshot per memory port, which is larger than this change. The text
       that a full table never blocks a fill is corrected, and the rate is
       a known issue. The table later grew to 64 slots, and the stream then
       runs at 0.5 with at most 37 slots in use (row 44).
     - top_alloc_slot_budget (write latency 58 and 64, with B collisions)
   * - 36
     - A refetch fix-up replays until an MSHR is free, while requests and
       visits wait as parked MSHR waiters, and the order between them was
       not defined. Under a bulk miss stream the refetch can lose each freed
       MSHR, its store keeps its in-flight entry and store row, and critical
       hits wait behind the held rows.
     - Hang or critical latency missed
     - One MSHR is kept for refetch fix-ups. Requests and visits allocate
       only while another entry stays free, and a refetch ignores the
       waiters, so it gets an MSHR within one MSHR lifetime. An operation
       that is replayed or parked for another reason is no longer a waiter,
       and woken operations are listed in the issue order
       (Microarchitecture section 5.1). A checker asserts that only a
       refetch takes the last entry.
     - top_refetch_mshr_starve, core_lookup (all MSHRs but one busy)
   * - 37
     - With one in-order hit queue and a replace that holds its pair for two
       cycles, an NPU read that uses the pair of the stash just ahead of it
       waits, so a stash stream with the NPU lagging by an even number of
       lines reaches about 0.33 line per cycle.
     - Throughput
     - Not fixed. A hit queue per bank pair changes the data array's hit
       queue and its in-order release, which are being reworked for the RAM
       wrapper. The rate is a known issue.
     - top_stash_rate_pairs
   * - 38
     - A clean leaves a dirty line with an uncorrectable word valid and
       clean, and its poisoned write-back waits for a slot. A read hit then
       finds the double error in a clean line, and its refetch takes the
       write-back's poison flag, so the read answers SLVERR where the
       interface specification gave OKAY with the memory's data.
     - Specification gap
     - The interface specification states the case (section 9): SLVERR,
       DATA_UNCORR_CLEAN from the read, and the line is not allocated. The
       RTL already behaved so.
     - top_ecc_clean_poison_read
   * - 39
     - The interface specification clears a poison entry in the
       serialization cycle of a whole-line write and the plan in S5. A read
       one cycle behind the write would find the entry and answer SLVERR,
       although it is serialized after the write.
     - Specification gap
     - The S5 clear is forwarded to the S4 table lookup of the same cycle,
       as the RTL already did. Both documents state it, and a checker
       asserts it.
     - top_alloc_poison_clear
   * - 40
     - Every partial store to a clean line takes a store row for its check
       read, and with both rows taken the hit queue stops. With a row held
       by a refetch, hits behind a burst of such stores can wait far longer
       than H = 24 cycles of the completion bound.
     - Latency bound
     - Not fixed. A refetch now holds its row for at most one MSHR lifetime
       (row 36). Taking rows only after the check read finds an error, or
       holding back only stores, changes the data array's hit queue, which
       is being reworked, and H is not yet derived with this wait.
     - top_store_rows_burst
   * - 41
     - A fill read or a write of a line is recorded one cycle after the
       age-matrix pick of an earlier write of that line. The architecture
       text moved the dependence to the slot one cycle after the pick but
       did not say whether the loaded write is still compared as an entry
       in that cycle, nor whether the move reaches a vector loaded in it.
       One reading gives no dependence (stale data, lost poison), the other
       an entry bit that never clears (hang).
     - Data, hang
     - The text now states the edges as the RTL has them. The slot table is
       written at the end of the loading cycle and compared from the next,
       a loaded write is compared as an entry only in its loading cycle, and
       the move in the next cycle applies to every vector loaded up to then.
       An entry bit clears only by the move.
     - order and order_short proofs, the same rules asserted in every
       top-level test, top_wb_order, top_alloc_wb_order
   * - 42
     - A walk's snapshot falls one cycle after the pick of a write that it
       must wait for. The slot was taken to be invisible in that cycle and
       the entry mark not followed, so the walk could end before the
       write's B and a remap go live ahead of it.
     - Data, hang
     - The slot is in the table from the cycle after the pick, so the
       snapshot marks it. A write loaded in the snapshot cycle is followed
       from its marked entry into its slot in the next cycle. The text
       states both.
     - Checker of walk waits in every top-level test, top_alloc_remap_b,
       top_remap_dirty, top_walk_clean
   * - 43
     - The interface specification still gave 8-bit memory IDs and 32
       slots, so a unit or testbench built from it would cut slot 37 of
       slice 5 down to slice 3, slot 5.
     - Specification gap
     - The interface specification gives 9-bit memory IDs, the slice in
       bits [8:6], the slot in [5:0], the MSHR in [4:0] with bit 5 zero,
       64 slots and 64 writes outstanding per slice. The memory-port unit
       test draws write IDs over all 64 slots.
     - mem_port, mem_port_s2, top_alloc_fill_error_walk
   * - 44
     - The slot hold was given as about 61 cycles from the last W beat. It
       runs from the load for AW to the cycle after B, about 67 cycles at
       the DRAM model's 58, so the stream keeps about 34 slots busy.
     - Budget
     - The architecture gives about 67 cycles and 34 slots. The test now
       prints the slots in use: at most 34 at a write latency of 58 and 37
       at 64, of 64.
     - top_alloc_slot_budget
   * - 45
     - A B frees a slot in the cycle in which a dependant of that slot's
       line is recorded. If the freed slot were loaded into the new vector,
       its bit would stay until another write used the slot.
     - Hang
     - A slot freed in the recording cycle is not loaded, and its poison
       flag is taken by the new fill, as the RTL already did. The text
       states it.
     - order and order_short proofs, top_alloc_wb_order, top_wb_order
   * - 46
     - An aging-sweep operation leaves S4 in cycle c and its slot frees only
       when S5 applies the outcome at the end of c + 1. If the sweep regained
       its credit from a record made in c, it could offer a third operation
       in c + 1 and hold a third injected slot, against its limit of two.
     - None shown (text)
     - No fault. The serialization record is driven from the S5 registers,
       so the credit returns at the end of c + 1 with the slot, and the
       inject port waits on its ready. Section 5.5 now states the cycle. A
       checker asserts that at most two injected slots hold sweep
       operations.
     - top_stash_aging, top_stash_epoch (mnd_chk_sweep_slots
       ``a_sweep_slots``)
   * - 47
     - With the slot update applied from S5, a request in S4 one cycle behind
       a same-line request that replays or parks reads that request's slot
       before the marker is written, passes S4 and is serialized ahead of
       the older request.
     - Ordering broken
     - The S4 answers take the markers and the MSHR waiter mark of the slot
       in S5 from its registered decision (one-entry bypass on the slot
       number), and no marker from a slot whose decision is to go.
     - core_sched (every answer against the model, with the S5 decision
       pending), make model (fault pipe-s5-hold)
   * - 48
     - A hit leaving S4 in cycle c enters the in-flight table at the end of
       c + 1. A request of its line one cycle behind, or a miss of its set
       choosing a victim, finds no entry, and with seven entries taken a
       second hit takes an eighth that S5 has already given away.
     - Data corruption
     - S4 compares its line with the allocation in S5, takes S5's way as
       busy when the set is its own (flag registered in S3), and counts the
       S5 entry as taken for the full and hold limits. The entry is chosen in
       S5, and a held write-back records its MSHR in the same cycle.
     - core_lookup, core_lookup_s3, top_lat_maint, top_random_full
       (mnd_chk_lookup ``a_alloc_not_full``, ``a_unique_line``)
   * - 49
     - A park decided in S4 in the cycle of an MSHR wake is applied one cycle
       later, when the wake has passed, and the request waits for a wake that
       never comes.
     - Hang
     - A park applied in the cycle of a wake or the two cycles after it goes
       straight to woken.
     - core_sched (phase C5, wake at distances 0 to 3 from the park), make
       model (fault pipe-park-wake)
   * - 50
     - A read reaches S4 in the cycle in which the bypass MSHR of its line
       frees and S5 reallocates that index to another line. A search result
       taken before S4 would merge the read into the other line.
     - None shown
     - No fault. The MSHR file is searched in S4 on its state of that cycle.
       A freeing entry matches nothing and the S5 allocation is compared with
       its own line, so the read misses and allocates its own fill.
     - make formal-mshr (``a_match_entry``, ``a_no_match_free``)
   * - 51
     - A read of a poisoned line one or two cycles behind the full-line write
       that clears the entry answers SLVERR if the lookup misses the clear.
     - None shown
     - No fault. The clear is made in S5 and forwarded to the S4 lookup of
       the same cycle, and two cycles behind the entry is gone.
     - top_alloc_poison_clear (reads one to four cycles behind the write)
   * - 52
     - With the slot update applied from S5, a replayed request entered S1
       again six cycles after its previous issue. Under saturating critical
       hits the in-flight table is full and each release is taken by the hit
       then in S4. The six-cycle loop locked to the data array's release
       pattern, and a bulk hit replayed for 88 cycles, so its scheduler wait
       reached 96 cycles against the bound of 64.
     - Latency bound
     - A replay decided in S5 is a candidate of the next pick in that cycle,
       which keeps the loop at five cycles. The derived wait is back to a
       maximum of 35 cycles. No rule yet reserves a freed in-flight entry for
       a replayed request, so the bound still depends on the loop not
       locking to the releases.
     - top_sched_wait, core_sched
   * - 53
     - A read merges in S4 into a bypass-read MSHR whose second beat is
       still due. In the next cycle its MSHR_MERGE is in S5 while the last
       beat of the earlier read is delivered. If the entry freed on its
       target list as it stood at the start of that cycle, it would leave
       with the new target, and the read would never be answered.
     - None shown (text)
     - No fault. A bypass-read entry frees only in a cycle without a merge
       into it in S5, an allocating entry frees only after its retire, when
       it matches no request, and a bypass write takes no merges. Section
       5.2 now states the rule. The split does not change it, since the
       MSHR command was sent from S5 before.
     - make formal-mshr (``a_free_complete``, ``a_merge_owned``),
       top_random_full
   * - 54
     - The first plan wrote the line from the line buffer after the fix-up's
       S5. A double-bit error found by that row read would drop the fill
       after the way was valid, an allocation or a clean that took the way
       meanwhile would wait for a fill_done that never comes, and a replace
       of the way could be overwritten by the late fill write.
     - Hang, data corruption
     - The line is written into the array first, and the fill-done fix-up is
       loaded by the write's fill_done. The way stays pending until the
       fix-up's S5, so nothing takes or reads it while its data is in the
       line buffer, and an uncorrectable row fails the fill before any tag
       changes. A checker asserts that no fill-done fix-up leaves ahead of
       its fill write.
     - top_race_partial_fill, top_ecc_mshr_fill, mshr
   * - 55
     - A partial write decided in S4 in the cycle the entry closes merges if
       the S4 answer does not yet show the close, and the fill write, read
       before its bytes land, leaves the acknowledged write out of the array.
     - Data loss
     - The close is registered with the write of the second beat, and the S4
       answers show it from the next cycle. A merge decided in the cycle of
       the second beat is in S5 as the entry closes and takes the line
       buffer's read port, so the fill's row read follows it and takes the
       merged row by forwarding. A checker asserts that no request merges
       into an allocating entry after its last fill beat.
     - top_race_partial_fill, mshr
   * - 56
     - The new order moved the cycles of the fix-up and the fill write
       without removing them, a life of 80 cycles against the 74 allotted.
     - Performance
     - The fill write now starts as the entry closes and the entry frees at
       the fix-up's S5, 79 cycles unloaded and 82 on average under the
       read-miss stream. Loading the fix-up at the close and replaying it in
       S4 until the fill is written would save about four more cycles, but
       changes the S4 decision of fix-ups in the lookup pipeline and still
       leaves the rate at about 0.41 against 0.5, so it is not done here.
     - top_alloc_miss_rate
   * - 57
     - The wake rule stood in two forms, the interface specification closed
       the entry one cycle ahead of the architecture, and MSHR_RETIRE no
       longer retired a filled entry.
     - Specification gap
     - The wake rule stands once, in section 5.2. The interface
       specification now closes the entry when the last beat is written into
       the line buffer. MSHR_RETIRE frees a filled entry, or retires it while
       a delivery or its victim's write remains. The life table counts the 58
       DRAM cycles from the AR handshake to the first R beat, as the
       interface specification defines the DRAM model's latency.
     - top_race_bypass_free, top_race_same_line
   * - 58
     - A line read of a poisoned line serialized as SER_POISONED one cycle
       ahead of a full-line write of the line, which merges into its fill and
       clears the poison entry in S5, answers OKAY with the poisoned data,
       because the fill took its poison flag from the table at its AR.
     - Data corruption
     - The MSHR file records at allocation that S4 found the line in the
       poison table, and the fill answers SLVERR whatever the table holds
       when its beats return.
     - top_race_poison_clear
   * - 59
     - A region remap moves a poisoned line's page to another slice, whose
       poison table has no entry, so the line reads OKAY with the data as
       written back.
     - Data corruption
     - A remap whose old or new range holds a line of any poison table is
       refused at the apply step (REMAP_CTRL.REFUSED), and the line keeps
       its entry under the old mapping. Found by a top-level test before
       this review.
     - top_remap_poison, top_remap_poison_clean, regfile_small
   * - 60
     - A region shrunk over a poisoned line that stays in its slice under
       both tables is refused, and the two documents disagreed on the rule.
     - Documentation, performance
     - The broad rule is kept on purpose and both documents now state it.
     - top_remap_poison_clean (a poisoned line outside both ranges does not
       refuse)
   * - 61
     - A line poisoned by the clean step while its slice's table is full
       takes no entry, so the remap applies and the line later reads OKAY.
     - Documentation
     - The specification qualifies the clean-step case with POISON_FULL,
       which software already treats as fatal (section 8.3).
     - top_ecc_poison_full
   * - 62
     - The cycles in which REFUSED clears and is set, against BUSY, were not
       given, so a read near the end of a remap had no expected value.
     - Documentation
     - REFUSED clears in the cycle after the START write and is set in the
       cycle in which REMAP_BUSY falls.
     - regfile_small
   * - 63
     - The refusal comes only at the apply step, after the hold, the drain
       and both range walks, so a remap that will be refused still stops
       every port for about 2,000 cycles or more.
     - Performance
     - Not changed. The specification tells software to check the poison
       table registers before START.
     - top_remap_poison
   * - 64
     - Every boundary split the cycle exactly between sender and receiver,
       so the wire between two units, the clock skew between them and any
       uncertainty had no budget, and no run times those wires.
     - Timing
     - The receiver takes each signal a twentieth of the cycle (130 ps)
       after the sender must deliver it (section 9.5).
     - make synth, make pnr
   * - 65
     - The top's port gates and the wire to the block's pins sat between a
       unit output due at four fifths of the cycle and a block pin due at
       the same time, with no budget.
     - Timing
     - The units' ports at the block's pins are timed at a quarter (inputs)
       and three quarters (outputs), the block's pins at a fifth and four
       fifths.
     - make synth, make pnr, make equiv-top
   * - 66
     - For hold the sender was held to 20 ps past its clock while the
       receiver counted on 50 ps, so the two ends did not meet.
     - Timing
     - The sender keeps its outputs 70 ps past its clock and the receiver
       counts on 50 ps. The chip's clock tree must match the units' trees
       within 20 ps at the fast corner, as section 9.5 states.
     - make pnr (hold at BC)
   * - 67
     - The port timing table of the plan and the constraints disagreed: the
       router's rows were missing, and the block's outputs had the wrong
       share.
     - Documentation
     - Section 9.5 lists every row of the constraints with both ends.
     - make synth and make pnr, which read the rows
   * - 68
     - A row of the constraints whose port name matched nothing was passed
       over while another name of the row matched, so a renamed port fell
       back to the default split at one end only.
     - Timing
     - Each name of a row must match a port of its direction, or the
       constraints stop with an error.
     - make synth, make pnr
   * - 69
     - The memory ports' error report to the register file had no boundary
       in the plan's table.
     - Documentation
     - Section 2.1 lists it. The report leaves the memory port's register.
     - top_mem_resp_stray (report in the cycle after the response)
   * - 70
     - The response check was not in the specification: no error kind, no
       interrupt bit, no log fields, no timing, no path from the memory
       ports to the register file.
     - Missing function
     - Error kind MEM_RESP, IRQ_STATUS.MEM_RESP, the log fields and the
       report cycle are specified (``doc/interface.rst`` sections 4.4, 8.2
       and 8.4), and each memory port reports through the top to the
       register file.
     - top_mem_resp_stray, top_mem_resp_last, regfile_full
   * - 71
     - A duplicate response that arrives after its ID was issued again
       passes the check and completes the newer operation with the older
       line's data, and the newer response is dropped only afterwards.
     - Data corruption (memory protocol fault)
     - Not changed, since AXI gives no means to tell the two apart. The
       specification states it and README lists it.
     - top_mem_resp_stray (strays to idle IDs are dropped)
   * - 72
     - The plan did not say whether IDs with unused bits set (bit 5 of a
       read, a slice the build lacks) have a flag.
     - Documentation
     - Such IDs match no flag and are dropped (section 6.1 of the plan,
       section 4.4 of the specification).
     - top_mem_resp_stray, top_mem_resp_stray_layout, mem_port
   * - 73
     - A stream at 0.25 line per cycle with a distance of 32 stamps 32
       prefetches at its start and at each page boundary, and about 20 more
       before the first frees its MSHR. Eight slices with 4 prefetch MSHRs
       per partition hold 32, so the rest are dropped and never issued
       again. Coverage comes to about 67 % against 90 %.
     - Target missed
     - Each partition stamps at most 24 prefetches at a port in any 88
       cycles (architecture section 10.2), about 3 per slice of a hashed
       stream. The coverage test fixes its stream length and order
       (interface section 12.9).
     - top_pf_stream, front_pa_stream
   * - 74
     - A prefetch waits in its router input stage while demand with
       credits reaches its slice every cycle (a pinned stash stream with
       NPU reads). DRAIN_BUSY then stays high without bound, so a reclaim
       walk and the next generation toggle wait, and the port's prefetch
       queue stops behind it.
     - Hang
     - The router drops a prefetch that has waited 64 cycles in its input
       stage. Every wait of a prefetch is bounded, and it leaves S5 within
       about 400 cycles of its stamp.
     - front_router, top_pf_commit_stream
   * - 75
     - The slices' generation flags reach the drain logic through one more
       register than those of the ports and the router, so a prefetch that
       moves from the router to a slice is counted nowhere for a cycle, and
       DRAIN_BUSY can fall while it is in flight.
     - Isolation breach
     - Every flag leaves one register in its unit, a slice's over its FIFO
       and S1 to S4 together, and goes straight into the drain logic. The
       flags are trusted from the second cycle after a toggle.
     - regfile_full, top_pf_commit_stream
   * - 76
     - A prefetch's fill-done fix-up issues ahead of the input queues and
       its fill write can hold back hits, so prefetching can delay a demand
       hit, against the plan's claim that it uses only idle cycles.
     - Timing
     - Stated as a cost (architecture section 10.9). The fix-up keeps its
       priority, because a demand read of the line parks until it has
       passed. The latency targets are measured with streams running, and
       the unloaded figures on an idle block.
     - top_lat_loaded_pf, top_lat_unloaded
   * - 77
     - A prefetch that is present or dropped writes no row, so a tag error
       that its lookup corrected is not written back and is counted again by
       the next lookup.
     - Specification gap
     - A prefetch writes a row in which its lookup corrected or found an
       error back as found, with no other change.
     - core_lookup_prefetch
   * - 78
     - The state entry had no field for the prefetched mark.
     - Documentation
     - The state entry has 11 data bits and 5 check bits, a 256-bit row
       with the same macros. Sweep, scrub and visits keep the mark.
     - core_lookup_prefetch, make synth
   * - 79
     - The specification did not let a verifier tell present from dropped
       prefetches, left the coverage test's stream length open, and did not
       state the confirming step, the stored DISTANCE, the reach of a
       PF_DISABLE write, the wait limits, the counter identity's conditions
       or the drain timing.
     - Specification gap
     - Interface section 6.9 names the event signals, states each rule and
       bound, and section 12.9 fixes the stream.
     - top_pf_counters, top_apb_regs, front_pa_stream
   * - 80
     - A stream read in short bursts with gaps, as in the isolation trace,
       starts a new entry at each burst, and each entry issues the same lines
       again, several prefetches per demand line.
     - Bandwidth
     - A confirmed entry also advances on a line it has already
       issued.
     - front_pa_stream, front_port_adapter
   * - 81
     - The scheduler counted prefetches in S1 to S5 among the operations
       that the replay and park queues must be able to take, so a prefetch
       could hold a demand issue for a cycle.
     - Timing
     - Prefetches are left out of that count, because they never replay or
       park.
     - core_sched
   * - 82
     - The specification said that a double-bit error in a tag entry clears
       the way's state, but the tag store keeps the state of a way whose tag
       alone is uncorrectable. Clearing it would also clear a pending fill's
       mark and let another miss take the way while the fill is in flight.
     - Specification gap
     - The specification states that a tag-only error keeps the state and
       a state error clears it. The design is unchanged.
     - core_lookup_prefetch
   * - 83
     - A stream over a region pinned to one slice, read at 0.25 line per
       cycle from one port, was said to be held by its partition's cap of 4
       prefetch MSHRs. The port's single prefetch credit for the slice comes
       back at best every four cycles and not while demand to the slice
       holds a credit, so no prefetch leads its demand read and all end
       present.
     - Budget statement
     - The one credit per port and slice is kept, and section 10.9 of the
       plan states the pinned case. Its coverage is reported without a
       limit.
     - top_pf_stream (pinned figures)
   * - 84
     - The plan said each ready register is loaded with the complement of the
       skid register's empty flag. Built so, the ready would be 0 with the
       skid empty after reset and would refuse every request.
     - Plan text
     - The plan states that the register resets to 1 and is loaded with the
       empty flag's next value, as the RTL does.
     - ready_copy, front_router
   * - 85
     - The plan said each ready register drives only its pin, but the ready
       of a prefetch input stage also forms the router's prefetch accept
       event.
     - Plan text
     - The plan names that second load. It meets timing at both corners.
     - front_router, front_pa_stream
