=============================
Minden-LLC Microarchitecture
=============================

1 Block structure
=================

The block is built from the units below, all with the prefix mnd\_ and joined
by SystemVerilog interfaces with modports. The top, mnd_llc, has flat ports
and instantiates the units for its build parameters. One clock and one
synchronous reset drive everything. What the ports and registers show is
specified in the interface specification, and this document describes how the
block produces it.

The reset reaches the units through two register stages (mnd_reset_stage).
The first sits in mnd_llc. The second has one copy for each port adapter,
memory port, the router, the memory crossbar and the register file, and each
slice makes its own, one copy for each large unit, so no copy drives more
than one unit's registers. Every register therefore takes the reset at the
same edge. While the stages catch up, mnd_llc holds the ready outputs, the
response and memory valids, RREADY, BREADY and irq low with a register that
follows rst_n directly.

::

          APB4                                                       irq
            |                                                         ^
   +--------v---------------------------------------------------------+-+
   | register file: tables, epochs, generation, counters, error log     |
   +---+--------------------+----------------------+-------------------+
       | cfg                | commands             ^ events
       v                    v                      |
   +----------+       +-------------+        +-----+-------------------+
   | port     | req   | slice       | slice  | slice x8                |
   | adapter  |------>| router      | req    |  scheduler              |
   | x4       | x3    |  input      |------->|  lookup S1..S5          |
   |          |       |  stages     |        |  tag, state, in-flight  |
   |  AXI4    |<------|  4x8 / 8x4  |<-------|  data array             |
   |  slave   | rdata |  crossbars  | rdata  |  MSHR file, write-back  |
   +----------+ wack  +-------------+ wack   |  response queues        |
        ^                                    |  walker, aging sweep    |
        |                                    +-----------+-------------+
    AXI4 x4                                              | mem x8
   (requesters)                                          v
                                           +-------------+-------------+
                                           | memory crossbar 8 x 4     |
                                           +-------------+-------------+
                                                         |
                                           +-------------v-------------+
                                           | memory port x4, AXI4      |
                                           +-------------+-------------+
                                                         |
                                                     LPDDR x4

The units are listed below with their modules and instance counts at full
size.

.. list-table::
   :header-rows: 1
   :widths: 18 32 8 42

   * - Unit
     - Modules
     - Count
     - Function
   * - Port adapter
     - mnd_port_adapter and its mnd_pa\_ submodules
     - 4
     - AXI4 slave, partition lookup and stamp, burst split, write collection,
       reorder buffer, B tracking, admission generation count, stream table
       and prefetch queue (section 10)
   * - Slice router
     - mnd_slice_router, mnd_router_input, mnd_router_xbar, mnd_router_rsp
     - 1
     - Region decode and slice hash, request crossbar with credits and a
       prefetch class granted last, response crossbar
   * - Slice
     - mnd_slice
     - 8
     - One cache slice with the units below
   * - Scheduler
     - mnd_slice_sched
     - 8
     - Input queues by class, replay and park queues, injection, aging,
       response-space reservation, prefetch FIFO
   * - Lookup pipeline
     - mnd_lookup_pipe
     - 8
     - Stages S1 to S5, conflict checks, victim selection, dispatch
   * - Tag store
     - mnd_tag_store, mnd_inflight_table, mnd_refetch_targets
     - 8
     - Tag and state row arrays with SECDED, initialization sweep, in-flight
       table, targets and store bytes of hits that may be refetched
   * - Data array
     - mnd_data_array
     - 8
     - Four banks, SECDED per word, read-modify-write, fill and victim
       transfers
   * - MSHR file
     - mnd_mshr_file
     - 8
     - 32 miss entries with merging, line buffers, fill forwarding,
       write-back-only entries for victims and cleans
   * - Aging sweep
     - mnd_stash_sweep
     - 8
     - Counts epoch boundaries per partition and injects one aging operation
       per set for each pass
   * - Write-back
     - mnd_writeback
     - 8
     - Victim buffer, write-back and no-allocate writes, table of lines
       awaiting B, per-line memory order, poison table
   * - Slice response
     - mnd_slice_rsp
     - 8
     - Per-port read-beat and write-ack queues towards the router
   * - Memory crossbar
     - mnd_mem_xbar
     - 1
     - Slices to memory ports by the memory-port function
   * - Memory port
     - mnd_mem_port
     - 4
     - AXI4 master for whole lines
   * - Maintenance engine
     - mnd_maint_engine
     - 1
     - One operation at a time (software command, remap clean step, reclaim
       walk), commands to the walkers, completion
   * - Slice walker
     - mnd_slice_walker, mnd_lookup_maint
     - 8
     - Set sequence of a walk, injection of visits, end of walk; S4 outcome
       and row update of a visit
   * - Register file
     - mnd_regfile, mnd_reg_apb, mnd_reg_control, mnd_reg_counters
     - 1
     - APB4 access and settings storage, epochs, generation and drain,
       maintenance and remap sequencing, counters, error log, interrupt

The common library provides the FIFO, round-robin arbiter, age matrix,
priority encoder, population count and SECDED encoder and decoder. Each RAM
sits behind one of two wrappers, mnd_ram_1rw and mnd_ram_1r1w (section 7).

2 Interfaces
============

The units are joined by the interfaces below, one file each. The modport
names show the direction.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Interface
     - Between
     - Carries
   * - mnd_cfg_if
     - register file to the units
     - Active partition and prefetcher settings, PART_EN, generation, QoS
       maps, region table, prefetch-disable bits, accept, epoch and
       settings-change pulses
   * - mnd_req_if
     - port adapter to router, one per port and class, and one per port for
       prefetches
     - Line request (mnd_req_t) with its write data, valid and ready
   * - mnd_slice_req_if
     - router to slice
     - Line request into a slice input queue or the prefetch FIFO, one credit
       pulse per class when an entry frees, and one per port for the FIFO
   * - mnd_rdata_if
     - data array and MSHR file to slice response, slice response to router,
       router to port adapter
     - Read beats (mnd_rdata_t) with port, reorder slot, beat, last and
       response
   * - mnd_wack_if
     - pipeline to slice response, slice response to router, router to port
       adapter
     - Write acknowledgements (mnd_wack_t)
   * - mnd_rsp_credit_if
     - scheduler and pipeline to slice response
     - Response-queue space taken at issue and given back on replay, park or
       miss
   * - mnd_inject_if
     - MSHR file, data array, scrub, walker and aging sweep to scheduler
     - Injected operations (fix-ups, maintenance, sweep, scrub)
   * - mnd_mshr_if
     - pipeline to MSHR file
     - S4 lookup answered in the same cycle, S5 command, wake pulse, next
       entry to allocate, entries in use
   * - mnd_darray_if
     - pipeline and MSHR file to data array
     - Hit operations, in-flight release, fill writes, victim reads and
       victim data
   * - mnd_ser_if
     - pipeline to monitors
     - Serialization record of each operation leaving S4
   * - mnd_evt_if
     - slice to register file
     - Counter events, prefetch events, error events, init done, poison
       table full, generations of the prefetches held
   * - mnd_maint_if
     - maintenance engine to slice walker
     - Maintenance command, ready and done
   * - mnd_walk_if
     - slice walker to pipeline
     - Selection of the walk in progress, one result per visit leaving S5,
       MSHR entries in use
   * - mnd_mem_if
     - slice to memory crossbar to memory port
     - Line-level AR, R, AW (with line data and byte enables) and B, with the
       slice index

2.1 Unit boundaries
-------------------

At full size the slices, port adapters, router, memory crossbar and memory
ports are placed millimetres apart around the SRAM macros, so every signal
between two top-level units leaves a register of the sender, directly or
through one short stage of selection after it (a queue head, a bypass
multiplexer or an arbiter's select). Such a signal leaves the sender by
three tenths of the cycle and is taken by the receiver at seven twentieths,
which leaves a twentieth for the wire and the clock skew between the units,
and the receiver's input logic has the rest. The constraints give each unit
this split at every port, so the timing of each unit alone bounds every path
that crosses a boundary, given the wire and skew allowance. The few ports
split otherwise are listed in section 9.5 with their reasons. Every ready and
credit is itself a register of the receiver, so no ready depends on another
unit's valid or data in the same cycle. Where a ready is registered, the
receiver holds a skid register or a lane queue that takes the one transfer
made while its ready falls. A skid register is bypassed when empty, so it adds
no cycle. A lane queue is the receiver's input register and adds one.

The boundary of every top-level interface is listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 26 40 14

   * - Interface
     - Between
     - Registered boundary
     - Added cycles
   * - mnd_req_if
     - port adapter to router input stage
     - Request from the adapter's line-queue register. Ready is a register
       copy of the empty flag of the input stage's skid register; a request
       into a free stage goes straight to the stage register
     - 0
   * - mnd_slice_req_if
     - router crossbar to slice
     - Request from the crossbar's slice register. Flow control by credits,
       returned from the scheduler's credit register
     - 0
   * - mnd_rdata_if, mnd_wack_if
     - slice response to router response crossbar
     - Beat from the slice's response queue or its bypass of the data
       array's output register. Ready is the empty flag of the lane's skid
       register in the router, or a register copy of it for read data; a
       beat that wins goes straight to the router's output register
     - 0
   * - mnd_rdata_if, mnd_wack_if
     - router response crossbar to port adapter
     - Beat from the router's output register. The adapter's ready is a
       constant, because every read holds a reorder-buffer slot and every
       write its acknowledgement count
     - 0
   * - mnd_mem_if AR, AW
     - slice to memory crossbar
     - Address from the write-back unit's registers into a lane queue per
       slice (two addresses, one write line), with the channel decoded on
       entry. Ready is the lane's full flag
     - 1
   * - mnd_mem_if R, B
     - memory port to memory crossbar
     - Beat or response from the port's input register into a lane queue of
       two per memory port. Ready is the lane's full flag
     - 1 on R, 1 on B
   * - mnd_mem_if R, B
     - memory crossbar to slice
     - Lane head through the per-slice arbiter into the write-back unit's
       input register. The slice's ready is a constant, because every fill
       has a line buffer
     - 0
   * - mnd_mem_if AR
     - memory crossbar to memory port
     - Address from the crossbar's register straight to the pins. Ready is
       the empty flag of the port's skid register
     - 0
   * - mnd_mem_if AW
     - memory crossbar to memory port
     - Line from the crossbar's register into the port's queue of two lines.
       Ready is the queue's full flag
     - 0
   * - mnd_maint_if
     - maintenance engine to slice walker
     - Command and valid from the engine's registers, ready from the
       walker's state register, done from its done register
     - 0
   * - mnd_evt_if
     - slice to register file
     - Events from the S5 and error-merge registers into the register
       file's input registers
     - 0
   * - Memory response errors
     - memory port to register file
     - Report from the port's error register into the register file's
       input register
     - 0
   * - mnd_cfg_if
     - register file to every unit
     - Settings and pulses from the register file's registers. The router
       compares requests with its own registered copy of the region table
     - 0
   * - Maintenance start
     - register file to maintenance engine
     - Software start, reclaim start, command and remap clean start into
       the engine's start registers. A start held there counts as busy
     - 1

The unloaded read hit keeps its 12 cycles (section 3). The unloaded miss gains
the two lane cycles, the slice's address lane and the crossbar's read-data
lane. Two boundaries on the hit path still carry logic on the receiving side
of the register, because a register there would add a cycle to every hit.
The slice's empty-queue bypass takes the crossbar's request into S1 and into
the response reservations in the cycle after the crossbar's register. The
reorder buffer's empty bypass takes the router's beat to RVALID and into its
segment register, while its busy and head flags follow a finished segment
one cycle later from a register.

3 Hit path
==========

The unloaded read hit takes 12 cycles from the AR handshake (cycle 0) to the
first valid R beat. The cycles are allotted as below.

=====  ===================  ==================================================
Cycle  Unit                 Work
=====  ===================  ==================================================
0      Port adapter         AR handshake, QoS lookup and stamp, AR captured
1      Port adapter         Admission, split of the first line, reorder
                            slot reserved, line request registered
2      Router input stage   req handshake, region compares and slice hash,
                            registered
3      Router crossbar      Region pick, arbitration with credits,
                            registered into the slice request
4      Scheduler, S1        Empty-queue bypass, set presented to the tag and
                            state arrays
5      S2                   Row data, SECDED check and correction
6      S3                   16-way compare, hit way, candidate mask
7      S4                   Conflict checks, replay or park, serialization,
                            victim selection
8      S5                   Slot update and in-flight entry from the S4
                            outcome register, row writes, dispatch
9      Data array           Bank address presented to the macros
10     Data array           Macro data, SECDED correction, registered
11     Slice response       Queue bypass, rdata valid, registered by the
                            router's response crossbar
12     Port adapter         RVALID from the router's register through the
                            empty reorder-buffer bypass
=====  ===================  ==================================================

At the interfaces this means that req_if.valid follows the AR handshake by two
cycles, slice_req.valid follows the req_if handshake by two cycles, the
slice's rdata.valid follows slice_req.valid by seven cycles for an unloaded
hit, and the router's port-side rdata follows the slice-side handshake by one
cycle. The port adapter drives RVALID combinationally from the router's
register when the ID has nothing older in the reorder buffer.

On a miss, the memory port raises ARVALID at most 4 cycles after S5, and a
fill beat reaches RVALID at most 6 cycles after the memory's RVALID, each with
one cycle in a lane queue of the memory crossbar (section 2.1).

4 Front end
===========

4.1 Port adapter
----------------

The partition of an AR or AW is looked up in the port's 128-entry QoS map
(flops) at the handshake, and the transaction is registered with the
partition's active settings, PART_EN and the generation as its stamp. The
lookup is done before the address register, so admission in the next cycle
starts from flops. Transactions then wait in small per-class transaction
queues. One burst
splitter per channel takes one line per cycle, critical first, and computes
the transfers of each line with shifts and masks for all burst types and
sizes. Reads reserve a reorder-buffer slot before issue. Writes collect their W
beats into a line of data and byte enables and are issued when the line is
complete. Each class has its own mnd_req_if to the router, so a bulk request
waiting for a credit never blocks a critical one.

The reorder buffer holds 64 lines of two beats with their responses
(mnd_ram_1r1w of 128 x 258). Lines are returned per ID in acceptance order,
and the beats of one line go out back to back. When a line arrives for an ID
with nothing older outstanding, it bypasses the RAM. B tracking counts the
acknowledged lines of each write and returns B in order per ID.

The adapter enforces the same-ID class rule at the channel, gates ARREADY and
AWREADY with cfg.accept and its limits, and counts outstanding transactions by
admission generation. Its old_gen_busy output tells the register file when the
previous generation has drained.

4.2 Slice router
----------------

The router has one input stage per port and class (12 at full size). The
input stage registers the request together with the results of 16 range
compares on 28-bit page numbers and the XOR hash. The lowest-index pick among
the regions and the one-hot select of the pinned slice run from these
registers at the start of the crossbar cycle. The pinned slice of each region
is decoded to one-hot from the table registers. The compares read the
router's registered copy of the register file's table. The copy is exact,
because a remap closes the ports and drains the router before the table
changes, and a request admitted when the ports reopen needs more than one
cycle to reach the router.

The request crossbar has one arbiter per slice. It picks among the inputs that
target the slice and hold a credit for the slice and class, critical first,
then real-time, then bulk, round robin among ports within a class, and sends
one request per slice per cycle. The router holds 4 credits per slice and
class, one per input-queue entry, and the slice returns one with a credit
pulse when an entry frees. Requests of one port and class keep their order to
each slice.

Each input stage has a skid register behind it, whose empty flag gives the
ready toward the port adapter (section 2.1). The response crossbar has one read
arbiter and one acknowledgement arbiter per port, each round robin over the
slices, and each takes one beat or one acknowledgement per cycle. Each slice
lane has a skid register that keeps a beat passed over by the arbiter. Beats
are arbitrated one at a time. Holding a grant until the second beat of a line
deadlocked two ports whose slices shared one fill path, and the reorder buffer
accepts beats in any order, so nothing needs them back to back.

The empty flag of an input stage's skid register enables every bit of that
register, and a read lane's flag also selects the lane's beat, so the layout
places the flag among hundreds of skid bits, far from the ready pin. Each of
these readies therefore leaves a register of its own, reset to 1 and loaded
with the empty flag's next value, which synthesis keeps apart from the flag.
Its only other load is the prefetch accept event of a prefetch input stage,
so the layout can place it beside the pin. An acknowledgement lane's skid
register has few bits, and its ready is the flag itself.

5 Slice
=======

5.1 Scheduler
-------------

The scheduler holds one input queue per class of SLICE_QUEUE_DEPTH (4)
entries, with the write data stored in the entry, a replay queue, a park queue
and five inject ports (MSHR fix-ups, data-array fix-ups, scrub, maintenance
walker, aging sweep). Each cycle it issues one operation into S1 in this
order:

1. Aged operations that can proceed, oldest first.
2. Fix-ups, oldest first. Each completes a fill, an error or a refetch, and
   the MSHR of a fill frees as its fix-up leaves S5 (section 5.7), so a
   fix-up goes ahead of the replay queue and every input queue. Only aged
   operations go first, because the 64-cycle bound on the wait of bulk
   traffic below counts no fix-up ahead of them.
3. The replay queue. Replayed operations keep their age.
4. Parked operations woken by the MSHR file, oldest first.
5. The critical input queue.
6. The real-time, then the bulk input queue.
7. Other injected operations (maintenance, aging sweep, scrub).

An operation is aged when its wait reaches the aging threshold. The threshold
sits below 64 cycles by a margin that covers all other operations that can
age in the same window (the twelve input-queue entries, the replay queue and
the five injectors), so no request waits more than 64 cycles while the
pipeline accepts. A parked operation is not eligible until woken, which keeps
an operation that cannot proceed from taking aged slots ahead of critical
hits.

A request is issued only when mnd_rsp_credit_if shows space in its port's
response queue (rd_space for a read, wr_space for a write), and it takes that
space. The pick reads the space of each slot from a register that follows the
flags one cycle behind, and the issue checks the live flag of the picked
port, so a pick made on a stale flag waits one cycle and is then made again.
The pipeline gives the space back when the request is replayed, parked
or turned into a miss.

The S4 decision reaches the slot pool from the S5 registers, one cycle after
it is made, so no S4 compare drives a slot state. The slot of the operation
in S5 still holds its issued state. The answers to the probe of the
operation then in S4 (section 5.2) therefore take that slot's markers from
the S5 decision instead of its state: a replay marker if it replays, a park
marker and the MSHR waiter mark of its park reason if it parks, and none if
it goes. A replay decided in S4 and applied in S5 is a candidate of the next
pick in the same cycle, so a replayed request enters S1 again five cycles after its previous
issue. Parked requests wait for the MSHR file's wake pulse and are then
re-issued oldest first. A park applied in the cycle of a wake or in the two
cycles after one goes straight to woken, because the wake can fall between
the decision and its application. While any request or maintenance visit is
parked for an MSHR, newer operations that need one park too, so a freed MSHR
always goes to the oldest waiter. A visit that needs an MSHR for its
write-back is one of these waiters and keeps its age like a request. An
operation that is replayed, or parked for another reason, is no longer a
waiter. A refetch fix-up is never a waiter. It replays until an MSHR is
free and may take the one entry that requests and visits leave free
(section 5.7), so it gets an MSHR within one MSHR lifetime however many
operations wait. The
replay and park queues are sized, and issue is held when
they could not take all operations in S1 to S5, so that at most 32
operations wait in a slice at once. A request that arrives while all queues
are empty and nothing older is eligible enters S1 in its arrival cycle.

5.2 Lookup pipeline
-------------------

The pipeline accepts one operation per cycle and never stalls. Its stages are
listed below.

=====  =======================================================================
Stage  Work
=====  =======================================================================
S1     Read the set's tag row and state row
S2     SECDED check and correction of all tag and state entries
S3     16-way tag compare, hit way, candidate-victim mask
S4     Compare the line with the MSHRs, the in-flight table, the poison table
       and the replay and park markers, then replay, park or serialize.
       Select the victim of a miss. Register the outcome
S5     Apply the slot update and the in-flight allocation, write both rows
       whole, dispatch
=====  =======================================================================

S4 reads every table and writes none. Its outcome, the row it writes and the
allocation it needs are registered into S5, and S5 applies them to the
scheduler's slot pool, the in-flight table, the tag store, the MSHR file and
the data array in one cycle. The work of S3 to S5 in the cycle of each stage
is listed below.

=====  ==================================  ==================================
Stage  Reads                               Writes at the end of the cycle
=====  ==================================  ==================================
S3     Forwarded row, walk selection,      S4 registers, slot pool probe
       slot pool probe (line and age)      registers in the scheduler
S4     S4 registers, probe answers, MSHR   S5 registers (outcome, slot
       file, poison table, in-flight       decision, rows, in-flight
       table, S5 registers for bypass      allocation, MSHR command)
S5     S5 registers, the in-flight         Slot state, in-flight entry and
       table's free entry, the MSHR        its MSHR, tag and state rows, MSHR
       file's free entry                   command, data-array operation,
                                           poison clear, acknowledgement
=====  ==================================  ==================================

An operation B in S4 therefore meets the decision of the operation A one
cycle ahead of it while A is in S5 and not yet applied, and the decision of
the operation two cycles ahead applied. Each table shows B the following of
A. A free or clear made by another unit in the cycle of B's S4 lookup is
seen as noted.

=================  ========================================  =================
Table              A one cycle ahead (in S5)                 A two cycles ahead
=================  ========================================  =================
Scheduler slots    A's slot is still issued. The probe       State applied
                   answers take its markers from A's S5
                   decision (one-entry bypass on the slot
                   number)
In-flight table    Not written. B compares its line with     Entry valid
                   A's allocated line, takes A's way as
                   busy when A's set is B's (flag
                   registered in S3), and counts A's entry
                   as taken for the full and hold limits.
                   A release in the same cycle is seen the
                   cycle after, so B can replay once more
MSHR file          A's command is forwarded to the S4        Entry valid
                   compare in the cycle it allocates. An
                   entry retiring or freed in that cycle
                   matches nothing
Victim buffer      Not searched in S4. A's victim line is    Recorded
                   recorded by the write-back unit in S5,
                   and B, which sees the forwarded row,
                   misses on it and its fill waits for the
                   write-back
Write slots        Not searched in S4. Memory ordering of    Unchanged
                   fills against writes is in the
                   write-back unit
Poison table       A's whole-line write clears its line in   Entry cleared
                   S5, and the clear is forwarded to B's
                   lookup in the same cycle
=================  ========================================  =================

Because the MSHR file and the poison table are searched in S4 on their state
of that cycle, a result is never older than the decision it feeds. A freed
MSHR matches nothing in the cycle it frees, and when S5 reallocates it in
that cycle to another line, only the new line matches. An MSHR never frees
in a cycle in which S5 holds a merge into it, so a read that merged in S4
keeps its entry until its own target is served.

S4 is the serialization point. It replays an operation whose line is in the
in-flight table or behind a replay marker of the same line, and the operation
goes to the replay queue with its age. It parks an operation that needs an
MSHR when none is free, that matches an MSHR whose merge is closed, or whose
line has a park marker. Markers make later operations to the same line follow
the earlier one in order. Each operation that leaves S4 without replay or
park is recorded on mnd_ser_if.

S5 never refuses an operation. It dispatches a read hit to the data array as
a read and a write hit as a write. A miss that needs the memory's data goes to
the MSHR file as MSHR_ALLOC_FILL, MSHR_BYPASS_READ, MSHR_BYPASS_WRITE or
MSHR_MERGE. A fill-done fix-up validates the way, clears pending, sets dirty
if writes were merged, applies the reader count of reads merged after a
partial stash and sends MSHR_RETIRE. Each write that leaves S4 is
acknowledged on mnd_wack_if, with space reserved by the scheduler. The victim
of a fill is replaced at once, since its tag entry takes the new line with
pending set, and the victim's line and dirty bit go with the MSHR command.

A write that covers the whole line and allocates (a full-line stash, or a
full-line write miss with WRITE_ALLOC) needs no fill and is finished in its
own lookup. S5 writes the way's final entry (valid, dirty, owner, RRPV 2, and
for a stash prot, readers and age 0), enters the way in the in-flight table
as for a write hit, and sends one replace operation to the data array. The
replace operation reads a dirty victim into a victim-buffer entry and then
writes the new line from the request's write data. A dirty victim takes an
MSHR that holds only its write-back (MSHR_WRITEBACK), allocated retired like
an MSHR_CLEAN entry so that it matches no request, and the write-back unit
records the victim's line in S5, before its data is read out, because a read
of that line can reach S5 as a miss one to three cycles later. A clean or invalid victim needs no MSHR. S4
parks the allocation when its victim is dirty and no MSHR is free, and
replays it when no in-flight entry is free, as for a hit. Requests to the new
line replay against the in-flight entry until the array write is done, and
the way is never a victim meanwhile, so no fill-done fix-up and no second
lookup are needed. Requests to the victim's line miss and allocate as usual,
and their fill reads wait for the victim's write-back (section 5.8).

Each hit, read or write, takes one of 8 in-flight table entries from S5 until
the data array reports the operation done. A maintenance write-back takes an
entry too, and holds it until the data array has read the line out for the
write-back unit. At most two entries are held that way, so hits always keep
six. A no-fill allocation uses one of the hits' entries and holds it until
its new line is written. S5 takes the lowest free entry, and the entry of a
maintenance write-back records its MSHR in the same cycle, since S5 also
allocates that MSHR. A line in the table is replayed
in S4 and is never a victim, which keeps a read-modify-write or a clean-line
refetch from being overtaken.

Row writes of S5 are forwarded to all younger operations of the same set in
S1 to S4. This includes the operation whose array read happens in the cycle
of the write, because the 1R1W arrays return the old row for a read and a
write of one address in the same cycle. No lookup slot is ever given up for a
row write. The victim is chosen in S4 from the forwarded row, so S5 only
applies, writes and dispatches. When S5 writes the set of the operation in
S4, S4 repeats its tag compare on the row that S5 writes. This keeps the
forwarding path into S4 starting at registers.

A maintenance visit (OP_MAINT) compares all ways of its set with the walk's
selection. The selection of each way (range compare of the way's line, owner,
way number, or the owner's active mask for a reclaim) is computed in S3 on the
forwarded row and registered, because two 34-bit compares of 16 ways do not
fit in S4 with the rest. S5 can change the tag of only the way it allocates,
so when S5 writes the set of the visit in S4, S4 takes that way's selection
from the bits the allocating operation carried and keeps the others. S4 then
parks the visit if a selected line has its fill pending or no MSHR is free for
its write-back, replays it if a line it changes is in the in-flight table or
two write-backs are already held, and otherwise lets it go. The visit's row
update drops or cleans the selected lines, and its write-back (the lowest
selected dirty way) goes to the MSHR file as MSHR_CLEAN.

The pipeline and the MSHR file follow the rules found with the protocol
models (Protocol Models, section 5). In particular S4 treats the operation in
S5 as already entered in the slot pool, the in-flight table and the MSHR
file, S5 never evicts the way that the same-set operation in S4 hits, an MSHR
that closes with its last fill beat shows the close in the S4 answers of the
next cycle (section 5.7), and a wake raised in the cycle in which S4 parks an
operation, or in either of the two cycles until S5 applies the park, also
wakes that operation (section 5.1).

5.3 Tag and state rows
----------------------

Each slice holds one tag row and one state row per set, both in mnd_ram_1r1w.
The entries (mnd_tag_t and mnd_state_t) are listed below. The tag field is sized for 64 sets, and its
upper bits are zero at 512 sets.

==============  ==============================================  =====  =====
Entry           Fields                                          Data   Check
==============  ==============================================  =====  =====
Tag             valid, dirty, owner[2:0], tag[27:0]             33     7
State           rrpv[1:0], pending, prot, readers[1:0],         11     5
                age[3:0], prefetched
==============  ==============================================  =====  =====

A tag row is 16 x 40 = 640 bits and a state row 16 x 16 = 256 bits. The entry
of way w sits at bits [w * 40 +: 40] of the tag row and [w * 16 +: 16] of the
state row, each with its check bits above its data. After
reset the tag store writes each row invalid, one set per cycle, and raises
init_done after the last. The scheduler issues nothing before that.

5.4 Victim selection and protection
-----------------------------------

The candidate mask of a miss holds the ways of the stamped way mask that are
not pending, not in the in-flight table and not protected. With PART_EN
stamped, a candidate must also be invalid or owned by the requesting
partition. S5 picks the lowest invalid candidate, else the lowest candidate
with the highest RRPV. If no candidate has RRPV 3, all candidates are aged by
the difference in the same row write. A new line is inserted with RRPV 2 and a
hit sets RRPV 0. The pick is a priority encode over a 16-bit mask, with no
search loop. An empty candidate mask turns the miss into a bypass.

A stash that allocates, or that hits or merges into a fill of a line its
partition owns, writes prot, readers and age 0 in the S5 row unless the
partition already holds PROT_CAP protected lines in the set. The count of
the partition's protected ways is taken in S3 on the row that S3 compared
and registered as two flags (below the cap, at most the cap), so S4 only
selects between them. When S5 writes the set of the operation in S4, S4
counts again on the S5 row, which comes from flops. A hit by a read of
another partition decrements readers in S5. A full-line stash writes its
count in its own S5 row write, and the reads behind it replay until its line
is written and then hit. Reads merged into a partial stash's fill are counted
in the MSHR entry (the reads of other partitions merged after the owner's
last stash) and the fill-done fix-up carries the count, so the decrement is
applied in the fix-up's own row write and costs no lookup.

5.5 Aging sweep
---------------

Each slice has one mnd_stash_sweep unit on the scheduler's sweep port. It
keeps a 4-bit count of waiting epoch boundaries per partition, incremented
by cfg.epoch_pulse and saturating at 15. When no pass runs and a count is
not zero, a pass starts, takes the set of partitions with a waiting
boundary as its mask, decrements their counts and offers OP_SWEEP for sets 0
to NUM_SETS-1 in order, each carrying the mask. S4 ages the protected lines
of the masked partitions in the set and clears those that reach their
owner's MAX_AGE (read from cfg, so a commit applies at the next visit). A
boundary during a pass is counted and served by the next pass.

Sweep operations have the lowest priority but age like requests, so an
unlimited sweep would fill the eight injected slots and hold back the
fill-done fix-ups that free MSHRs. The unit therefore keeps at most two
operations in the scheduler and regains a credit when the serialization
record shows one of them leaving S4. The record is driven from the S5
registers in the cycle in which S5 applies the outcome and the injected slot
frees, so the next operation is offered one cycle later and a third slot is
never held.

5.6 Data array
--------------

The data array has four single-port banks of NUM_SETS x 8 rows of 288 bits,
each row four 64-bit words with (72,64) SECDED. Codeword k of a row sits at
bits [72k +: 72], with the data in the low 64 bits and the check bits above. Set bit 0 selects a bank
pair, the beat selects the bank in the pair, and the row is {set >> 1, way}.
A line read or line write takes both banks of a pair for one cycle.

A hit read reads and corrects both beats before the first goes out on the
slice's rdata interface, and sends only the beats the request asked for. A hit
write writes fully covered beats directly. A partly covered beat is read,
merged with the byte enables, re-encoded and written, which takes the pair for
two cycles. A store to a clean line also reads a beat it does not touch, only
to check it, in the same cycle as its other bank accesses. A store that writes
one beat whole and leaves the other alone therefore holds its in-flight entry
until that read returns, two cycles longer than a write without a read, as
long as a read hit does. done_valid releases the hit's in-flight entry.

The MSHR file offers fill writes and victim reads on two ports of their own,
at most one fill write and one victim read per cycle, and they share each
pair with hits. A pair takes one operation per cycle, chosen in this order:
the merge write of a hit that owns the pair, a hit, the victim read, the fill
write. A victim read and a fill write on different pairs therefore issue in
the same cycle when no hit takes either pair. On one pair the victim read
goes first, because each victim read unblocks a fill, unless the fill write
has waited more than 8 cycles. A miss-path operation that has waited more
than 8 cycles also holds back the hits of its pair until it issues. Two
victim reads or two fill writes never issue together, because the victim
buffer takes one victim per cycle and the MSHR file reads one line-buffer
row per cycle, so a second line would have nowhere to go. fill_done reports
a completed fill write, and victim data goes to the write-back unit.

Each pair reports one error event per hit access, so no event waits for
another. A hit read that corrected a word pushes a scrub request
into a queue of four towards the scheduler's scrub port. The scrub passes S4
as a hit when its line is still in the way and not in flight, takes an
in-flight entry and is executed as a read-modify-write of both beats with no
bytes of its own. Victim reads report no event here. Their flags travel with
the victim to the write-back unit.

A replace operation of a no-fill allocation goes through the hit queue like a
write hit. With a dirty victim it reads the line out of its way into the
victim buffer in the first cycle and writes the new line in the next, so it
holds its pair for two cycles, and otherwise it is a line write of one cycle.
The victim's flags go to the write-back unit as for any victim read, and
done_valid releases the in-flight entry after the write.

The victim buffer has one write port, so the array returns at most one
victim per cycle over both pairs. A replace with a dirty victim and a victim
read from the MSHR file are never issued in the same cycle, even on
different pairs, and the victim read waits. Both take the same fixed number
of cycles from issue to return, so their read-outs never meet. A bound
checker asserts at most one victim return and one victim-buffer write per
cycle.

A clean-line hit read whose requested beats hold an uncorrectable word sends
no beat and keeps its in-flight entry. A store to a clean line whose read
beats hold one drops its merge write and keeps its entry in the same way. The
array queues a FIXUP_REFETCH that names the entry, in a queue as deep as the
in-flight table, with its dirty flag set for a store. In S4 the fix-up replays
until an MSHR is free, including the entry kept for refetches (section 5.7).
In S5 it sets the way's fill pending, sends
MSHR_REFETCH and releases the entry. For a read the command carries the read's
target and the read's response space goes back. For a store it carries the
store's bytes as a merged write, so the MSHR's line buffer holds them under
the fill and its fill-done fix-up sets dirty. The targets and the bytes are
kept in mnd_refetch_targets, the targets per in-flight entry and the bytes
in two rows of 576 flops that only partial stores of clean lines take. A row
frees when its store completes or its refetch fix-up passes S5. A partial
store to a clean line that finds both rows taken waits at the head of the hit
queue until one frees, which holds back the hits behind it for a few cycles
on an error path that is rarely taken. The refetch then completes as a fill
into the same way.

5.7 MSHR file
-------------

The MSHR file has 32 entries. An entry is FREE, ACTIVE (it matches its line),
or RETIRED (the line is in its way, and only the delivery of a merged read
or the write-back of its victim remains). It holds the line, set and way,
whether it allocates or bypasses, the victim's line and dirty bit, a list of
up to four merged reads in order (port, reorder slot, beats and an after-write flag), the count of
reads of other partitions merged after a stash of the owner, and a line
buffer. The line buffer keeps merged write bytes as a row of 512 data bits and
64 byte enables, stored as nine (72,64) SECDED codewords in a 32 x 648
mnd_ram_1r1w, and the two fill beats in two 32 x 288 banks of four codewords.
Codeword k of a row covers bits [64k +: 64] of the row and sits at bits
[72k +: 72], with its check bits in the top eight.

Merges follow the order reads, writes, reads. A write after a read that
followed a merged write cannot merge, a bypass-read entry takes reads only,
and a bypass-write entry takes nothing. A full target list closes the entry
to reads. Once both fill beats are in the line buffer, the entry is closed
until it retires or frees. The S4 answers
(s4_match, s4_merge_ok, s4_alloc_ok) already include the S5 command of the
same cycle, so the pipeline needs no forwarding for MSHR state.

Memory R beats fill the line buffer, keeping bytes already written by merged
writes. Waiting reads get their beats as they arrive, and reads after a merged
write wait for the beat so that they see the merged bytes. The entry closes
with the write of its second beat, and the S4 answers show the close from
the next cycle on. From then on a request that meets it parks until the
entry retires or frees, and no merge is added. A merge decided in S4 in the
cycle of the second beat is in S5 as the entry closes. An allocating entry
then reads its line from the line buffer, once its victim has been read out,
and writes it into its way. The row read holds every merge, because a merged
write in S5 takes the line buffer's read port for its own row read, so the
fill's read follows it by a cycle and takes the merged row from the merge
stage by forwarding. The fill_done of the write loads FIXUP_FILL_DONE into
the entry's inject register in the same cycle. The fix-up sets the way's state in S5 and answers
MSHR_RETIRE, which frees the entry, or retires it while a merged read still
waits for delivery or its victim's write has not left the slice. Requests
parked on the line wake then and find the line in the array. A request that
meets the entry in S4 in the cycle it frees parks and is woken by that
free's pulse (section 5.2).

The line is written into the array before the fix-up changes the tags, so
the tags never name a way whose data is still in the line buffer, and a row
read that finds an uncorrectable word turns the fill into a failed fill
before any tag changes. The fix-up therefore follows the fill write rather
than starting its own read of the row after S5, which would save no cycle,
since the fix-up's six cycles through the pipeline are longer than the four
of the write.

The life of a read miss that allocates, with no other traffic in the slice
and the DRAM model at 58 cycles, is given below. Cycles count from the S5 of
the allocation. The read of a dirty victim is offered on the victim port in
cycle 1, issued in cycle 2 and in the victim buffer by cycle 5, beside the
fill read, so it adds nothing to the life.

=====  ===============  ====================================================
Cycle  Unit             Step
=====  ===============  ====================================================
0      S5               MSHR_ALLOC_FILL takes the entry, the write-back unit
                        records the fill read
1      Write-back unit  Fill read picked, AR register loaded
2      Write-back unit  AR leaves the slice
4      Memory port      AR accepted by the DRAM model
62     Memory port      First R beat, 58 cycles after the AR
63     Memory port      Second R beat
65     MSHR file        First beat from the slice's R register, to the line
                        buffer and to waiting reads
66     MSHR file        Second beat into the line buffer
67     MSHR file        Entry closed, line-buffer row read for the fill write
68     MSHR file        Row corrected and merged
69     MSHR file        Fill write offered on the fill port and issued
70     Data array       Bank pair written
71     MSHR file        fill_done, FIXUP_FILL_DONE loaded
72     Scheduler        Fix-up taken from the inject port
78     S5               Fix-up sets the way's state, MSHR_RETIRE, entry
                        freed
79     MSHR file        Entry free, wake pulse
=====  ===============  ====================================================

Cycles 4 to 63 belong to the DRAM model and cycles 0 to 4 and 63 to 66 to
the registered path to and from it. Cycles 67 to 78 write the line and then
pass the fix-up through the pipeline, and 79 cycles is the shortest life of
an allocating read miss. A fill that waits for the B of an earlier write of
its line adds that wait, and a crowded R path in the memory crossbar adds a
cycle or two between cycles 62 and 66.

An entry that holds only a write-back, for a clean (MSHR_CLEAN) or for the
dirty victim of a no-fill allocation (MSHR_WRITEBACK), is allocated RETIRED,
so it matches no request, and it does no fill. The victim of an MSHR_WRITEBACK entry arrives
from the replace operation tagged with the entry, so the entry issues no
victim read of its own. A bypass-read entry frees after its last beat is
delivered. On a fill error, waiting reads get the memory's response, except on
a beat that the writes merged ahead of the read cover whole, which is
delivered from the line buffer with OKAY. A fill answered SLVERR for poison is
handled the same way. The merged bytes of a failed fill are handed to the
write-back unit once the entry's victim-buffer slot is free and are written
to memory with their byte enables. The entry stays ACTIVE and closed, so
requests of the line park on it, until that write's last W beat has left the
slice. Only then is FIXUP_FILL_ERROR injected, which invalidates the way and
retires the entry, and from then on the write is held in its table slot,
where a later fill of the line waits for it. An entry whose memory write has
been issued frees when the write's last W beat has left the slice, and not
at its B (section 5.8). The wake pulse fires whenever an entry retires or
frees.

One entry is kept for refetch fix-ups. S4 lets a request or a maintenance
visit allocate only while another entry stays free (s4_alloc_spare), and a
refetch fix-up may take the last one (s4_alloc_ok). A refetch holds the
in-flight entry of an operation that is already serialized, and for a store
also a store row, so it must not wait behind the MSHR waiters. The other
operations therefore see 31 entries.

Fill beats are encoded as they arrive. A merged write reads its row in S5,
merges its bytes into the corrected row one cycle later and writes the
encoded row in the cycle after, so decode and encode never share a cycle.
The first write into an MSHR that holds no written bytes starts from an empty
row instead, as an allocation does, and ignores what it read. A
row read while its merge or its write is in flight is forwarded from these
stages. A double-error word that the write does not cover keeps its data and
is written with two check bits inverted, so it stays uncorrectable. The
shared read port corrects the row in the cycle after the read, ahead of the
registers of the delivery, the fill write and the send to memory. Only one
row is read per cycle, so the read-outs share one error source of the slice.
A merged-write row in which the read port corrects a word it uses is written
back corrected through the write stage, so later read-outs find it clean and
one upset is counted once. Fill beats are not written back, so an upset in
a fill beat is reported by each read-out that uses it.
A fill write that finds an uncorrectable word is dropped and
marks the fill failed, so the entry takes the fill-error path. The send to
memory passes the row's error flags to the write-back unit, which poisons the
line when the row leaves. The direct delivery of memory beats does not pass
through the buffer, so the unloaded miss latency is unchanged.

5.8 Write-back
--------------

The victim buffer has one entry per MSHR (mnd_ram_1r1w of 32 x 648). It holds
a dirty victim, or the data and byte enables of a no-allocate write or a
fill-error write, as nine 64-bit words with (72,64) SECDED, so a write-back
never waits for a buffer and never blocks a fill. The row is corrected as it
is read out for the AW. The buffer has one write port, which takes at most
one victim from the data array per cycle (section 5.6), and a row handed over
by the MSHR file waits for a cycle without a victim. The write-back unit records the line of each write in
S5, when its MSHR is allocated, so later memory operations of the line see it
before its data is in the buffer.

Each write takes a slot of the slice's table of lines awaiting B when it is
loaded for its AW, and the slot index is its memory ID. The table has 64
slots of a line address, a poison flag and a valid bit, in flops. A slot is
held from that load to the cycle after its B reaches the slice, about 67
cycles at the DRAM model's 58 (section 9.4), so a stream of one write-back
every other cycle keeps about 34 slots busy and the table leaves a margin of
about 30. When the write's last
W beat has left the slice, its victim-buffer entry frees, and so does its
MSHR once the MSHR has no fill outstanding. The slot frees at the write's B.
A write that finds no free slot stays in its victim-buffer entry until a slot
frees, which cannot deadlock because every outstanding write gets its B.
Waiting writes take free slots oldest first, by the cycle in which each was
recorded, using an age matrix over the victim-buffer entries. A write
therefore has at most 31 older writes ahead of it, one per other
victim-buffer entry, and gets a slot within one B latency of the slots ahead, so a stream of newer write-backs cannot hold
back a write that a walk waits for. Fills use MSHR IDs and need no slot, so a
full table does not stop a fill read. The writes that wait for a slot keep
their MSHRs, though, so a full table can make misses park for an MSHR.

Memory operations of one line keep the order of their creation. A fill read,
and a write, of a line waits until every earlier write of that line, in a
victim-buffer entry or in the table, has had its B, and writes of one line
are issued oldest first. At most one write of a line is therefore
outstanding at the memory, and a line holds at most one slot.

Each fill read and each waiting write keeps two dependence vectors: one over
the victim-buffer entries whose writes are earlier, of the same line and not
yet loaded for their AW, and one over the table slots. Both are loaded from
the line compares of the cycle in which the operation is recorded. The slot
table is written at the end of the cycle in which a write is loaded, so from
the next cycle on the write is compared as a slot and no longer as an entry.
A slot freed by a B in the recording cycle is not loaded, and its poison
flag is taken instead. Every later B that a fill waited for replaces its
flag, and the writes of one line get their B in creation order, so the fill
keeps the flag of the newest earlier write. The write loaded in the recording cycle is still
compared as an entry. The dependence on it, in vectors loaded in that cycle
or earlier, moves to its slot in the next cycle, from registers of the
loaded entry and the slot it took. An entry bit clears only by this move,
and a slot bit only at that slot's B. Until the move the entry bit holds the
dependant back, and the slot cannot see its B that early. The late
age-matrix pick therefore never reaches the dependence flags.

The write-back unit also holds the slice's poison table of four lines
(mnd_poison_table), which S4 checks for each request. A line enters it when
its row leaves for memory with an uncorrectable word, found either by the
array read of the victim or by the buffer read-out. The write keeps the
same poison flag in its victim-buffer entry and its table slot. A fill read
takes the poison flag of the newest earlier write of its line, also when the
error is found after the fill was created, which happens when a read of a
victim's line is serialized before the victim is read out. A fill whose flag
is set, or whose line is in the poison table when its R beats return, has
its beats answered SLVERR, so the MSHR file handles it as a failed fill and
does not allocate. A whole-line write seen in S5 clears the line's entry, and
also marks a waiting write of that line so that it makes no entry. The clear
is forwarded to the table lookup of the operation in S4 in the same cycle,
because that operation is serialized after the write. That write
keeps its own flag for the fills that already wait for it, since they were
serialized before the whole-line write.

The table has no insert port from outside the slice, so an entry never moves
between slices. A region remap that would move a line of the table to
another slice is refused by the register file (section 7), which keeps each
line in the table of the slice that serves it.

Error events of a slice come from eight sources (tag check, two data-array
pairs, fill responses, write responses, written data, poison entries and the
MSHR line buffer).
mnd_err_merge registers the first record for the error log together with the
number of corrected and uncorrectable events of each partition, the kinds
seen and a several-flag, so the register file counts every event.

5.9 Slice response
------------------

The response unit keeps one read-beat queue and one acknowledgement queue per
port. Reads reserve two beats at issue, so data-array beats are never
refused. MSHR fill beats use a valid and ready handshake, and an empty queue
is bypassed on the hit path.

6 Memory side
=============

The memory crossbar connects the NUM_SLICES mnd_mem_if masters to the
NUM_MEM_PORTS memory ports by the memory-port function of each line. It
arbitrates round robin per memory port, separately on AR and AW, and prefixes
the slice index to the MSHR index of a read, or to the write slot of a write,
to form the 9-bit AXI ID (slice in bits [8:6]). A read's MSHR index is
zero-extended to the 6 bits of the slot index. R and B are routed
back by the slice bits of the ID. The memory port turns a line-level AR into a
two-beat INCR read and a line-level AW into a two-beat INCR write with WSTRB
from the byte enables. R and B each pass through one register per memory
port, which takes only responses that match an outstanding operation (section
6.1). Each slice takes one R beat and one B per cycle, chosen round robin
among the memory ports, so a register that waits for its slice lowers RREADY
or BREADY for at most NUM_MEM_PORTS - 1 cycles. Because each fill has a
reserved line buffer, the slice itself never refuses R. The slice registers
each R beat once more before the MSHR file, because the crossbar's pick and
the MSHR file's bookkeeping of the beat do not fit in one cycle.

6.1 Response check
------------------

A response that names no operation of the block would otherwise be routed by
its ID bits into an MSHR or a write slot that is idle or that belongs to
another line, and could complete that operation with another line's data.
Each memory port therefore keeps one outstanding flag per read ID (slice and
MSHR) and per write ID (slice and write slot), set when the address is
accepted at its pins, and one beat flag per read ID. A read's flag clears
with its second beat and a write's flag with its B. An R beat or a B whose
ID has no outstanding flag is accepted at the pins and dropped. The beat of
an outstanding read takes LAST from the port's own count, and a beat whose
RLAST differs from that count is passed on. Each dropped response and each
RLAST mismatch is reported to the register file as error kind MEM_RESP,
which sets IRQ_STATUS.MEM_RESP. The operation whose response was lost waits
until the block is reset, so software treats the interrupt as fatal. A
response whose ID is outstanding is taken as that operation's, so a late
duplicate that arrives after its ID was issued again is not caught before it
completes the newer operation. IDs with the bit between slice and MSHR set, or
with a slice index that the build lacks, match no flag. The
flags are looked up in the cycle the response is accepted, from the ID at
the pins, so the check adds no cycle to a fill or a write-back.

At full size each memory port holds 256 read flags, 256 beat flags and 512
write flags (8 slices of 32 MSHRs and 64 write slots). Only the ID bits that
name a flag are decoded, and the flag lookup, a 256- or 512-way AND-OR of
one-hot ID matches, feeds the valid bit and LAST of the input register only.
The data register loads on every handshake, so its enable does not wait for
the lookup.

7 Configuration and maintenance
===============================

The register file holds the shadow and active partition settings, QoS maps,
region tables, epoch timers and counters, and drives the active values on
mnd_cfg_if. At an epoch boundary it copies committed shadow settings to the
active set and pulses epoch_pulse. A change that affects admission sets a
pending generation flip, which happens once the ports report no transaction
of the previous generation outstanding. Counter increments from all slices are
registered once and summed, so several slices can count in one cycle.
An APB read is decoded in the setup phase, where each of the seven register
groups (global, partition, QoS map, region, counter, poison, prefetch
counter) registers its
own read value and the decode registers which group answers. The access
phase only selects that group's value onto PRDATA, so transfers keep zero
wait states.

The maintenance engine (mnd_maint_engine) sits beside the register file and
runs one operation at a time: a software clean or invalidate, the clean step
of a region remap, or a reclaim walk. It sends a mnd_maint_if command to the
walker of each slice concerned (every slice, or the one named by a set-and-way
operation), collects their done pulses and drives MAINT_BUSY and the
completion pulses. Each start is registered before it acts, so the command
reaches the walkers two cycles after the start, and MAINT_BUSY rises in the
cycle after it. A remap clean is two range walks, old range then new
range, with page bounds widened to lines. A remap clean that arrives in the
cycle of a software start waits for that operation. The remap sequence (hold,
drain, clean both ranges, apply, release) is sequenced by the register file,
which also requests the reclaim walk. The register file keeps a copy of the
shadow entry taken as the clean starts and applies that copy, so the entry
applied is the one whose ranges were cleaned.

A remap is refused when a poison table holds a line of either range, because
the entry could stay in a slice that no longer receives the line. The check
does not work out whether the new table would move that line, so it also
refuses remaps that would leave it in place (interface section 6.8). The poison
tables of all slices already reach the register file for readback, so the
check needs nothing in the slices. Each cycle, every valid entry's page is
compared with the old and the new range (the old range from the active entry,
the new one from the copy), and the match of each entry is registered. The
apply step, one cycle after the clean step's done, takes the OR of these
registers, so it sees the tables of the done cycle, when each write-back of
the walk has had its B and has made its entry. If any bit is set, the active
entry is left alone and REMAP_CTRL.REFUSED is set. The compares are four page
comparisons of 28 bits per entry, 128 in the full build, against a
registered or a multiplexed bound, and sit on no path of the request traffic.

The slice walker (mnd_slice_walker) turns the command into a set sequence. A
setup cycle subtracts the range bounds and picks the first set and the count
of sets, so a short range visits only its own sets. The walker offers one
OP_MAINT visit at a time on the scheduler's maintenance inject port and holds
a token for each visit between offer and S5, four at most, which leaves inject
slots for the MSHR fix-ups. Visits age in their inject slots like any injected
operation, and the aging margin of section 5.1 already counts all eight inject
slots, so the 64-cycle scheduler wait holds with a walk running. S5 returns a result per visit on mnd_walk_if. A
result that asks for another visit of the set (further dirty lines) keeps its
token and goes to a revisit queue, which is served ahead of new sets and
never overflows because each token covers at most one entry.

When every token has come back, the walker takes a snapshot of the
occupied victim-buffer entries, the table slots and the MSHRs in use, and
waits until each of those writes has had its B. A write loaded before the
snapshot cycle is already in its slot at the snapshot, because the table is
written at the end of the loading cycle. A write loaded in the snapshot cycle
or later is followed from its marked entry into its slot in the next cycle,
by the same registers that move the dependence vectors.
An MSHR in use at the snapshot can still hand over a write afterwards, the
merged bytes of a failed fill or the row of a no-allocate write, so its
victim-buffer entry stays marked until the MSHR frees, and each write loaded
from a marked entry marks its slot. Every memory write of the
slice passes through a victim-buffer entry and a slot, so this covers the
walk's own write-backs and every write of a selected line queued before the
walk, including lines no longer in the array (rule R12 of the protocol
models). Writes created later are not waited for, so the wait is bounded by
the time to write out 32 buffer entries and 64 slots, and a walk under a
stash stream ends. The walker then pulses done. Waiting for busy MSHRs is no
longer enough, because an MSHR frees before its write's B, and waiting for
the table to empty would not end while new write-backs keep arriving.

8 RAMs
======

Arrays of 4,096 bits or fewer are flops. Larger arrays are tiled from the
ASAP7 macros, fakeram7 for single-port (1RW) and fakeregfile for one-read
one-write (1R1W) arrays. The wrapper picks the macro whose tiles use at least
half their bits, then the fewest tiles, then the least area, and keeps the read
latency at one cycle. The macros have no write mask, which is why rows are
written whole and partial beats are read-modify-writes. A 1R1W macro returns
the old data for a read and a write of one address in the same cycle, and the
users forward around it. The arrays and their macros are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 10 16 8 24 24

   * - Array
     - Per
     - Depth x width
     - Type
     - Full build
     - Layout build
   * - Tag rows
     - slice
     - NUM_SETS x 640
     - 1R1W
     - 40 fakeregfile_128x64
     - 10 fakeregfile_64x64
   * - State rows
     - slice
     - NUM_SETS x 256
     - 1R1W
     - 16 fakeregfile_128x64
     - 4 fakeregfile_64x64
   * - Data bank (4)
     - slice
     - NUM_SETS * 8 x 288
     - 1RW
     - 16 fakeram7_2048x39 per bank (4096 rows)
     - 4 fakeram7_256x256 per bank (512 rows)
   * - MSHR line buffer
     - slice
     - 32 x 648
     - 1R1W
     - 15 fakeregfile_32x46
     - 15 fakeregfile_32x46
   * - MSHR fill bank (2)
     - slice
     - 32 x 288
     - 1R1W
     - 7 fakeregfile_32x46 per bank
     - 7 fakeregfile_32x46 per bank
   * - Victim buffer
     - slice
     - 32 x 648
     - 1R1W
     - 15 fakeregfile_32x46
     - 15 fakeregfile_32x46
   * - Reorder buffer
     - port
     - 128 x 258
     - 1R1W
     - 5 fakeregfile_128x64
     - 5 fakeregfile_128x64

A slice uses 164 macros at full size and 74 in the layout build. With the
reorder buffers, the full build has 1,332 macros and the layout build 168.
Queues, the in-flight table, the poison table and the QoS maps are flops.

9 Budgets
=========

9.1 Hit and miss path
---------------------

The hit path of section 3 spends its 12 cycles as below, against a target of
12 or fewer.

===================================================  ======
Step                                                 Cycles
===================================================  ======
Port adapter (lookup, stamp, split, reorder slot)    2
Router (input stage, crossbar)                       2
Scheduler bypass and lookup S1 to S5                 5
Data array read and correction                       2
Response queue and router response register          1
Total                                                12
===================================================  ======

A miss leaves S5 in cycle 8, the memory port raises ARVALID by cycle 11, and
the first fill beat reaches RVALID at most 5 cycles after the memory's first R
beat. An unloaded miss therefore takes at most the hit latency plus the DRAM
latency plus 4 cycles, against the allowance of 8.

9.2 Bandwidth
-------------

A slice performs one lookup per cycle and returns one 256-bit beat per cycle,
half a line. Eight slices give 8 x 32 bytes x 384 MHz, about 98 GB/s, against
about 49 GB/s at the four requester ports and the same at the four memory
ports. The data array has two bank pairs, each moving one line per cycle, so
fills and victim reads fit beside the hits.

9.3 MSHR and reorder-buffer coverage
------------------------------------

A read miss that allocates holds its MSHR for 79 cycles when unloaded, 58 of
them in the DRAM model (section 5.7). Requests can take 31 of the 32 MSHRs,
since one is kept for refetch fix-ups, so a slice sustains at most 31 / 79,
about 0.39 read misses per cycle. The budget is 0.5, which 31 MSHRs reach
only with a life of 62 cycles and 32 MSHRs with 64. Both are shorter than
the DRAM latency plus the registered path to memory and back, and shorter
than the miss latency that the target allows (hit latency plus the DRAM
latency plus 8), so the budget is not met at the DRAM model's latency and
the shortfall is listed as a known issue. top_alloc_miss_rate (make test)
measures the rate and the average life of read-miss MSHRs on the stream given
in results section 1. They come to 0.361 misses per cycle at 81.8 cycles with
clean victims and 0.349 at 82.6 with dirty ones, the extra cycles being R
beats that wait in the memory crossbar. At full port load a slice sees
0.25 line requests per cycle if every request misses, which the MSHRs cover.
A dirty victim is read on the array's victim port at allocation and
sent as two W beats soon after, so it adds nothing to the life unless its
last W beat leaves after the fill write, because the MSHR frees at the later
of the two and the wait for B is held by a table slot instead. A full read
and write miss load with dirty victims therefore needs about 20 MSHRs
(0.25 x 79), and the 60% load point about 12, of the 31 that requests can
take. The 64 table slots cover 128 cycles from the load for AW to B at one
write-back every other cycle, about twice the round trip of about 67 cycles
at the DRAM model's 58. Should the MSHRs run out
under an unusual load, misses park while hits keep their slots. The 64-line
reorder buffer covers one port's half line per cycle over a 128-cycle miss.

9.4 Stash stream into a pinned slice
------------------------------------

A region pinned to one slice must take the ISP port's 0.5 line per cycle of
full-line stashes with dirty victims while the NPU reads each line behind.
The slice then needs the resources below, the first three counted per two
cycles and the last two as entries held at once.

=====================  ===================================  =========  =====
Resource               Use                                  Needed     Limit
=====================  ===================================  =========  =====
Lookup slots           One stash and one NPU read           2          2
Bank-pair operations   One victim read, one stash write,    3          4
                       one NPU read
Memory writes          One write-back                       1          n/a
MSHRs                  Write-back only, about 12 cycles     about 6    32
                       each from S5 to the last W beat
Table slots            About 67 cycles each from the load   about 34   64
                       for AW to the cycle after B, at the
                       DRAM model's 58
=====================  ===================================  =========  =====

The write-backs spread over the four memory ports by the address function.
With the NPU reading right behind, the lookup slots are fully used, so every
aging-sweep visit, scrub and replay in that window takes a slot from the
stream and no margin is left. The table slots are about half used at the
DRAM model's latency. top_alloc_slot_budget measures at most 34 slots in use
at a write latency of 58 cycles and 37 at 64. A write-back that finds no slot keeps its MSHR until
one frees, which the MSHRs cover. top_stash_rate measures both phases,
the stash stream alone and with the NPU reading.

9.5 Port timing
---------------

Every unit is timed alone against port delays that refer to the clock at one
of its own flip-flops, which stands for the neighbouring unit's register on
the balanced clock tree at each corner. Synthesis, before any tree exists,
counts the same delays from the edge at the registers. A signal between two
units leaves the sender by three tenths of the cycle and is taken by the
receiver at seven twentieths (section 2.1). The twentieth between them
(130 ps) is left for the wire and the clock skew between the two units. For
hold the sender keeps each output 70 ps past its clock and the receiver
counts on 50 ps, so the chip's clock tree must match the units' trees within
20 ps at the fast corner. The ports timed otherwise are listed below as the
share of the cycle by which the sender delivers and at which the receiver
takes the signal.

==========================================  ======  ========  ==============================
Ports                                       Sender  Receiver  Reason
==========================================  ======  ========  ==============================
Block inputs (requester, memory, APB)       0.2     0.25      The SoC's budget for the
                                                              block's pins, and the top's
                                                              port gates
Block outputs (requester, memory, APB,      0.75    0.8       The same
irq)
Router request (valid and fields, not its   0.2     0.25      The slice's empty-queue
write data) to the slice, router read data                    bypass and the port adapter's
and write acknowledgement to the port                         reorder bypass on the hit path
adapter                                                       (section 2.1)
Slice read data and write acknowledgement   0.4     0.45      Response queue bypass of the
to the router                                                 data array's output register,
                                                              on the hit path
Port adapter old generation flag to the     0.6     0.65      Compare of the register file's
register file                                                 generation with every open
                                                              transaction
Register file maintenance and remap clean   0.6     0.65      Start decode from the engine's
start to the maintenance engine                               busy flag and the APB write
==========================================  ======  ========  ==============================

The SoC delivers the block's inputs at a fifth of the cycle and takes its
outputs up to four fifths, and the units behind the pins leave a twentieth to
the top's port gates and the wire. The three rows of the hit path keep logic
beside a register where a register would add a cycle to every hit. The last
two rows pass through a unit between two registers of another, so the
sender's logic starts from an input that arrives at seven twentieths of the
cycle. The constraints fail when a listed port name matches no port, so a
renamed port cannot fall back to the default split at one end only.

10 Stream prefetcher
====================

Each port adapter finds unit-stride read streams in its own demand traffic
and issues prefetches of the lines ahead of them. A prefetch is a read lookup
that brings a line into the cache and answers nothing. It changes timing
only. No read returns other data, no ordering rule of the interface
specification changes, no prefetch evicts a line of another partition, and a
prefetch is dropped wherever it would hold a resource that a demand request
needs. It is never waited for. The enable and the distance are set per
partition (interface section 6.9).

10.1 Stream table
-----------------

Streams are found in the port adapters, because the slice hash spreads
consecutive lines over the slices and no slice sees a stream. The stream
table of a port (mnd_pa_stream) has 32 entries. Partition p owns entries 4p
to 4p + 3 by their index, so one partition's traffic never allocates,
replaces or trains another partition's entries, and the table carries
nothing between partitions. An entry holds a valid bit, the last demand line,
a direction, a step count, the next line to prefetch and the issue limit.
The four entries of each partition keep their recency order in an age
matrix.

The table is trained by the port's demand read line requests. The read burst
splitter issues at most one line per cycle into the class line queues, and
each line it issues is copied into a training register in the next cycle, so
the table compares one line per cycle and adds nothing to the hit path. A
request trains the table when its stamp has READ_ALLOC set and its
partition's prefetcher is enabled in the active settings. Only the four
entries of its partition are compared with its line. A line matches an entry
when it equals the entry's last line, or when it lies one or two lines beyond
the last line in the entry's direction. An entry with no direction yet
matches in both directions. A confirmed entry also matches a line beyond its
last line that it has already issued, that is a line not beyond its
next-prefetch pointer, so a stream read in short bursts with gaps keeps its
entry instead of starting new ones that issue the same lines again. The
outcomes are listed below, and when several entries match, the lowest index
wins.

====================  ========================================================
Compare               Action
====================  ========================================================
No match              The least recently used entry of the partition takes
                      the line with no direction and a step count of 0
Same line             The entry becomes the most recently used, nothing else
                      changes
Ahead                 The entry advances to the line. The first step sets the
                      direction and a count of 1, and the second step
                      confirms the entry and issues at once
====================  ========================================================

Each advance of a confirmed entry sets its issue limit to the demand line plus
the distance, in the entry's direction, clamped to the last line of the demand
line's 4 KiB page in that direction. The next-prefetch pointer moves to the
line after the demand line when it lies at or behind the demand line. The
entry then has lines to issue while its pointer has not passed its limit. A
stream that reaches the end of its page stops there and continues into the
adjacent page only when a demand read advances the entry into that page,
because the next page may belong to another buffer or another mapping.

10.2 Prefetch queue
-------------------

Entries with lines to issue take turns round robin, and one line per cycle
enters the port's prefetch queue of 4 entries. The pointer of the issuing
entry moves one line on. Each partition may stamp at most PF_WINDOW_LIMIT
(24) prefetches at a port in any PF_WINDOW (88) cycles, about the life of a
prefetch from its stamp to the free of its MSHR. A shift register of 88
stages records the partition of each stamp, and a count per partition rises
with a stamp and falls when the stamp leaves the register. A partition whose
count has reached the limit issues nothing until a stamp leaves. Without the
limit, the jump of the issue limit at a stream's start and at each page
boundary stamps DISTANCE prefetches at once, and together with the
prefetches stamped while the first ones are in flight, these exceed the 4
MSHRs per slice that a partition may hold, so the excess is dropped and
those lines are never prefetched. A line is stamped as it enters the queue, from the
cfg values of that cycle, as a new transaction is: the partition, its active
settings, CTRL.PART_EN and the current generation. A stream entry therefore
never issues under settings older than the active ones. A prefetch carries
its line, its port, its stream entry and its stamp. It has no reorder-buffer
slot and gets no response. When the queue is full, the table issues nothing.

The head of the queue goes to the router on the port's prefetch mnd_req_if,
from a register. Each queue entry compares its line with the last line of its
stream entry every cycle and registers the result. A prefetch whose line is no
longer beyond its entry's last line, in the entry's direction, has been
overtaken by the demand stream and is discarded before it leaves, as is one
whose stream entry has since been replaced or cleared. Because the compare is
registered, and the table is trained from a register, a prefetch can still
reach the head of the queue up to four cycles after the line request that
overtakes it left the burst splitter, and the head stays offered until the
router takes it. It is then dropped as present or merged into by the demand
read, which costs a lookup and changes nothing else.

While cfg.accept is low (initialization and a remap's hold), the table is kept
clear, the queue is emptied and nothing new is issued. A prefetch already
offered to the router stays until the router takes it, because a valid request
is never withdrawn. It carries the old generation, so the remap's drain waits
for it, and the router's table copy is still the old one when it arrives. At an epoch boundary at which partition
p's active settings change (cfg.part_change[p]), the entries of p are cleared
and p's prefetches in the queue are discarded. A discarded prefetch is not
counted, because only the router's acceptance counts a prefetch as issued.

10.3 Router
-----------

Prefetches are a fourth request class. Each port has an input stage for its
prefetch mnd_req_if, built like the demand stages with region compares, hash
and a skid register, so a prefetch never waits in a demand stage. The router
holds one prefetch credit per port for each slice, and the slice returns it on
slice_req.pf_credit[port] when the port's FIFO entry leaves. One port's
prefetches therefore never take another port's place.

The crossbar arbiter of a slice grants a prefetch only in a cycle in which no
demand input stage that targets the slice holds a credit for it, and picks
round robin among the ports' prefetch stages. The request goes out on the
slice's mnd_slice_req_if with prefetch set. A prefetch that has waited
PF_FIFO_TIMEOUT (64) cycles in its input stage, counted from the cycle after
the stage took it, is removed in the cycle its wait reaches the limit unless
it is sent in that cycle, and counted as dropped (PF_DROP_TIMEOUT). Demand
traffic that keeps a slice's crossbar busy therefore holds a prefetch, and
the port's prefetch queue behind it, for at most 64 cycles, which bounds the
drain of an old generation. In the crossbar cycle the region
pick also selects the region's bit of cfg.pf_disable, which the router
registers every cycle. A prefetch into a region whose bit is set is removed
from its input stage in that cycle without a credit and counted as dropped
(PF_DROP_REGION). A prefetch into no region is never dropped there.

10.4 Slice prefetch FIFO
------------------------

Each slice holds its prefetches in a FIFO of NUM_PORTS entries
(mnd_sched_prefetch), one per port's credit, outside the slot pool and its
age order. A request with prefetch set enters the FIFO and never a class
queue, and it never takes the empty-queue bypass. The head is offered to S1
as OP_PREFETCH only in a cycle in which the scheduler's pick finds no other
eligible operation at any level. A prefetch takes no response space, never
ages and never enters the replay or park queue. Each entry counts the cycles
it has waited, and the head is dropped when it has waited PF_FIFO_TIMEOUT
(64) cycles (PF_DROP_TIMEOUT), counted from the cycle after it entered, unless
it is issued in that cycle. Entries keep their arrival order and arrive at
most one per cycle, so only the head can reach the limit first. A prefetch
in S1 to S5 never replays or parks, so the scheduler leaves prefetches out of
the count of operations that the replay and park queues must be able to
take. A prefetch
therefore never enters the aging margin or the 64-cycle bound of the bulk
class.

10.5 Lookup
-----------

A prefetch passes S1 to S3 as a read. S4 decides it with the compares it
already makes for every request and adds none of its own. The first rule of
the list below that applies decides.

==  =========================================================  ===============
No  Condition in S4                                            Outcome
==  =========================================================  ===============
1   Hit in any way, or the line matches an MSHR, an in-flight   Present
    entry, or a replay or park marker
2   The line is in the poison table                            PF_DROP_POISON
3   The stamp has no READ_ALLOC                                PF_DROP_NO_ALLOC
4   The candidate mask is empty                                PF_DROP_NO_VICTIM
5   Fewer than pf_min_free MSHRs are free (8 of 32)            PF_DROP_MSHR_FREE
6   An operation is parked as an MSHR waiter, or the           PF_DROP_MSHR_WAITER
    operation in S5 parks as one
7   pf_slice_cap MSHRs hold prefetches (8 of 32)               PF_DROP_SLICE_CAP
8   pf_part_cap MSHRs hold prefetches of the same partition    PF_DROP_PART_CAP
    (4 of 32)
9   Otherwise                                                  Allocated
==  =========================================================  ===============

The MSHR counts include the S5 command of the same cycle, as the other S4
answers do. A line whose write-back awaits its B is not searched, because
its fill already waits at the write-back unit. A prefetch is never a bypass,
never replays and never parks. A present or dropped prefetch writes no row
and takes no in-flight entry, so a prefetch hit changes no RRPV, protection,
reader count or age. The one exception is a row in which S2 corrected or
flagged an entry. A prefetch then writes the row back as found, corrected,
with no other change, as every lookup does, so the error is counted once. An allocated prefetch is a read-allocating miss without
a target. S5 replaces the victim's tag entry with the new line, fill pending
and the prefetch's partition as owner, and sends MSHR_ALLOC_FILL with
prefetch set. A dirty victim is written back as for any miss. Every prefetch
that leaves S4 is recorded on mnd_ser_if as OP_PREFETCH, with outcome
SER_MISS_ALLOC when it allocates and SER_OTHER otherwise.

10.6 Fill and usefulness
------------------------

An MSHR keeps two flags for a prefetch. The hold flag is set at the
allocation and counts the entry against the caps of section 10.5 until it
frees. The mark is set at the allocation and cleared by the first demand
merge. The first demand read that merges into a marked entry counts as
useful (PF_EVT_USEFUL_MERGE) for the prefetch's partition, reported from the
read's S5. A demand write that merges clears the mark without counting. The
fill-done fix-up of an entry whose mark is still set writes the way's state
with RRPV 3 and prefetched set, so an unused prefetch is the first victim of
its set. An entry whose mark was cleared fills as any read miss, with RRPV 2.

A demand read hit on a way with prefetched set clears the bit in its row write
and counts as useful (PF_EVT_USEFUL_HIT) for the line's owner. A demand write
hit clears it without counting. A fill error leaves the line unallocated, and
merged reads get the error response as for any miss.

10.7 Generations and drain
--------------------------

A prefetch belongs to the generation of its stamp and is outstanding from its
entry into the port's queue until it leaves S5. Each unit drives
pf_gen_busy[1:0] from a register, bit g set when the unit held a prefetch of
generation g in the previous cycle: the port adapter in its queue, the router
in its prefetch input stages, skid registers and crossbar slice registers,
and each slice in its FIFO and S1 to S4. Every flag shows the registers of the
same previous cycle, so a prefetch that moves from one unit to the next at an
edge is counted by exactly one unit in the flags of every cycle.

The register file takes a prefetch of the generation before the current one
as outstanding for STATUS.DRAIN_BUSY and for the toggle rule. It takes every
flag straight from the unit's register, with no input register of its own,
whether the flag comes from a port adapter, the router or a slice, so all
flags reach the drain logic one cycle after the state they show and a
prefetch that crosses a unit boundary at an edge is counted in every cycle.
A slice drives its flag from one register over its FIFO and S1 to S4. A
prefetch stamped in the cycle before a toggle enters its queue at the
toggle's edge and shows in the flags one cycle later, so the register file
trusts the prefetch flags only from the second cycle after a toggle and
reads DRAIN_BUSY as 1 in the cycle after it. A prefetch that has
left S5 with an MSHR is an in-flight fill, which the reclaim walk's snapshot
and the remap's clean step already wait for. Reclaim walks and remaps
therefore never meet a prefetch admitted under the old settings, and a 1-bit
generation cannot wrap under one.

The wait of a prefetch is bounded. The head of a port's queue waits at most
65 cycles for its router input stage, because the stage sends or drops within
64 cycles, so a prefetch leaves the queue within 4 x 65 cycles, the router
within 64 more and the FIFO within 64 more, and it leaves S5 within about
400 cycles of its stamp. The drain of an old generation therefore ends within
that bound after the last transaction of the generation has completed.

10.8 Counters
-------------

The events of the five prefetch counters come from registers of the units
below and are summed per partition in the register file, as the other
counters are.

==============  ==============================================  ============
Counter         Event                                           Source
==============  ==============================================  ============
PF_ISSUED       Prefetch accepted by a router input stage       Router
PF_PRESENT      Outcome 1 of section 10.5                       Slice S5
PF_FILLED       Outcome 9 of section 10.5                       Slice S5
PF_DROPPED      Region drop, FIFO time-out, outcomes 2 to 8     Router, slice
PF_USEFUL       Demand read hit on a prefetched way, first      Slice S5
                demand read merged into a marked MSHR
==============  ==============================================  ============

Every issued prefetch ends in exactly one of PF_PRESENT, PF_FILLED and
PF_DROPPED, so once the block is idle the issued count equals the sum of the
other three.

10.9 Budget and isolation
-------------------------

A confirmed stream issues at most one prefetch per demand line after its
first distance lines in each page, so prefetch lookups never exceed the
stream's demand reads plus the distance for each page it enters. A prefetch
takes S1 only in a cycle that no other operation wants, but its fill costs
what a demand fill costs: one fill write, which a hit of its bank pair can
wait behind once the write has waited 8 cycles, and one fill-done fix-up,
which issues ahead of the input queues. A demand hit can therefore wait a
cycle for a prefetch's fix-up, and the targets are measured with streams
running. The fix-up keeps its priority, because a demand read of the line
that arrives after the fill parks until the fix-up has passed. At most 8
MSHRs per slice hold prefetches, so demand keeps 24. A distance of 32 lines runs 128 cycles ahead of a stream at 0.25 line per
cycle, which covers the 76-cycle miss, and 64 cycles ahead at 0.5 line per
cycle, where the demand read merges into the prefetch's MSHR. A hashed stream
at 0.25 line per cycle keeps about 22 prefetches in flight over the eight
slices in steady state, and eight consecutive lines of a hashed stream fall
in eight different slices (interface section 1.3), so about 3 per slice.
The peak is larger. At a stream's start and at each page boundary the issue
limit jumps by the distance, and without pacing the port would stamp 32
prefetches at once and about 20 more before the first of them frees its
MSHR, about 7 per slice against the cap of 4. The window limit of section
10.2 holds a partition to 24 stamps in 88 cycles at each port, 3 per slice
of a hashed stream, which leaves the cap one MSHR of margin and still passes
the 22 stamps that the steady stream needs in that window. At 0.5 line per
cycle the limit holds the prefetcher to about half of the stream's lines,
and the others are covered only by merges behind the demand. A stream in a
region pinned to one slice is not prefetched at all when it is read at 0.25
line per cycle or faster from one port. The port's one prefetch credit for
that slice comes back at best four cycles after its FIFO entry issues, two
cycles through the slice's and the router's credit registers and two to
grant and send the next, and a grant waits for every cycle in which demand
to the slice holds a credit. The prefetches then reach the slice no faster
than the demand reads, the pointer never builds a lead, and each prefetch
finds its demand read's MSHR and ends present. A second credit per port
would let the stream run ahead until the partition's cap of 4 prefetch MSHRs
in the slice holds it, which a trial showed at about 15 % coverage. The
pinned figure is reported and has no limit.

No prefetch evicts another partition's line, because it allocates under the
victim rules of a demand miss and the stream tables are owned per partition.
The FIFO entries are owned per port and no partition holds more than half of
a slice's prefetch MSHRs. A prefetch still uses lookup cycles and MSHRs that
the demand traffic of every partition shares, so the coverage of one
partition's prefetcher, like its miss latency, falls when another partition
loads the same slice. The isolation targets therefore bind a partition whose
prefetcher is off while the thrashing partition's prefetcher is on, and the
change with both on is measured and reported.

Software sets PF_DISABLE on stash regions. A prefetch of a line ahead of its
stash would fill the line into the reader's ways, and the stash would then hit
a line it does not own and leave it unprotected.
