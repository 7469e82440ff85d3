===========================
Minden-LLC Protocol Models
===========================

Each slice is the ordering point for the lines it serves, so its ordering,
merge and replay rules are model-checked in Murphi before the lookup pipeline
and MSHR RTL are trusted. Two models are kept in model/. The message model
(mnd_slice_msg.m) describes one slice, its MSHR file and its memory port as
atomic steps that exchange messages. The pipeline model (mnd_lookup_pipe.m)
describes the five lookup stages cycle by cycle with the tables they read and
write. Both run at the smallest size at which requests collide, one set with
two lines and two ways. The message model also has one write slot, so that a
write can find the table of lines awaiting B full.

``make model`` builds and checks both with Rumur (Debian package rumur) and
fails if either reports an error. It runs outside CI. Rumur's C output is
compiled with ``cc -O2 -mcx16 -pthread`` and checked on one thread. Fields
that an entry does not use are undefined, so that idle entries do not split
states. Build files go to ``BUILD_DIR`` (default /tmp/mnd-model), and a
relative ``BUILD_DIR`` is not used, so that nothing is built in the tree.
``make -C model faults`` runs the deliberate test faults of section 7.

1 Message model
===============

1.1 Contents
------------

The message model holds the elements below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Element
     - Modelled as
   * - Requester ports
     - ISP and NPU, each a program of up to three line requests issued in
       order. The ISP way mask holds way 0 only, the NPU mask both ways.
   * - Maintenance walker or prefetch stream
     - A third requester. As the walker it issues one clean of a line or of
       the whole set.
       A visit writes back the lowest selected dirty way and visits the set
       again above that way while further selected lines are dirty. After
       its last visit the walk takes a snapshot of the writes in
       victim-buffer entries and in the write slot, and it ends when each of
       them has had its B. As a prefetch stream it issues up to two
       prefetches in order, each under the way mask of the ISP or the NPU
       partition.
   * - Aging sweep
     - One epoch boundary per run starts a pass. The pass visits the set
       once and, with MAX_AGE 1, ends the protection of every line stashed
       before the visit.
   * - Serialization point
     - One atomic step per request that replays, parks, merges, hits,
       allocates or bypasses it. The order of these steps is the
       serialization order.
   * - Replay and park
     - One list in age order, with the reason and a wake flag per entry
   * - Tag and state row
     - Per way: invalid, valid or fill pending, line, dirty and protected
   * - In-flight table
     - Hits from serialization until the data array completes, the way of a
       full-line allocation until its replace operation has written the
       line, and the way of a clean until it is read out
   * - MSHR
     - Allocate, bypass read, bypass write, clean or write-back-only entry,
       with merge phase, line buffer and byte enables, fill state and poison
       flag, victim-buffer entry with its poison flag, and no-allocate write
   * - Write order
     - One queue per line of the memory writes in creation order. A write is
       named by its victim-buffer entry until it is issued and by its write
       slot until its B.
   * - Write slot
     - The table of lines awaiting B, one entry. A write takes it when it is
       issued, which also frees its victim-buffer entry and MSHR, and gives
       it back at its B.
   * - Poison
     - A poison-table entry per line (no capacity limit), the poison flag of
       each write, and for the checks the bytes of each line whose data was
       lost
   * - Memory port
     - One read channel per MSHR and one write channel per write slot, with
       the MSHR or the slot index as ID
   * - Memory
     - Commits and answers outstanding requests in any order. A fill may
       return SLVERR.
   * - Data
     - Two bytes per line. Each write carries a value of its own, and a
       partial write writes byte 0 only.

Request kinds are read, no-allocate read, full and partial write,
no-allocate write, full and partial stash, clean of a line, clean of the set
and prefetch. A full-line write or stash that allocates is complete at its
serialization step. Its replace operation (victim read-out, then the write of
the new line) is a later event, and a dirty victim takes a write-back-only
MSHR. A victim is chosen among the candidates of the requester's mask,
invalid ways first, and any valid candidate otherwise, so every replacement
order is covered. In the programs that allow it, a dirty victim may carry an
uncorrectable word, so its line is lost and must read as SLVERR until a
full-line write. A read hit, or a partial store hit, on a clean line may find
an uncorrectable error and become a refetch, which carries the store's bytes
as its first merged write. A stash protects its line with a reader count of
1, and a later NPU read or the aging sweep releases it. Each response of the
memory is checked against the state of its MSHR or write slot, and a
response that the state does not expect is an error.

A prefetch is decided in one step by the first rule that applies. It is
dropped as present when its line hits, has an MSHR, is in the in-flight
table or has a replayed or parked request, and it is dropped when its line
is poisoned, when its mask has no candidate, when fewer than PF_MIN_FREE
MSHRs are free, when a request is parked for an MSHR, or at the slice or
partition cap. Otherwise it allocates an MSHR with no target and a
fill-pending way, as a read miss does, and completes. Demand reads and
writes merge into that MSHR in the usual order, and its fill, fill error,
dirty victim and fix-up follow the rules of any fill. A prefetch never waits
and never enters the held list.

1.2 Sizes
---------

The sizes of the message model are listed below.

=================================  ===========================================
Item                               Value
=================================  ===========================================
Lines, sets                        2 lines in 1 set
Ways                               2
MSHRs and victim-buffer entries    2
Write slots (lines awaiting B)     1
Requesters                         2 ports, 1 walker or prefetch stream
Requests                           3 per port, 1 clean or 2 prefetches
Data                               2 bytes per line, values 0 to 7
Errors per run                     1 clean-line uncorrectable, 1 fill error,
                                   1 lost dirty victim
Epoch boundaries per run           1
Prefetch limits (pf_min_free,      2, 1, 1 (the values of mnd_pkg at 2
pf_slice_cap, pf_part_cap)         MSHRs)
Start states                       20 programs x 16 line patterns
=================================  ===========================================

1.3 Start states
----------------

Each start state is one of the programs below. A 4-bit pattern moves any of
the first four requests of the program to the other line. Programs 2, 6, 9
and 17 take only the low three bits, so that the run stays under five
minutes. This gives 288 start states. Programs 3, 4, 5 and 12 have one epoch
boundary.

.. list-table::
   :header-rows: 1
   :widths: 6 30 64

   * - No.
     - Case
     - Program (A and B are the two lines)
   * - 0
     - Merge order
     - ISP: read A, partial write A, read A. NPU: write A, read A.
   * - 1
     - Fill after write-back
     - B dirty in way 0. ISP: read A, partial write B. NPU: read B, write A.
   * - 2
     - Two memory writes of one line
     - B dirty in way 0. Walker: clean B. ISP: partial write B, read A.
       NPU: no-allocate write B, read B.
   * - 3
     - Bypass around a protected line
     - B protected in way 0. ISP: read A, partial write A, read A.
       NPU: no-allocate read A, no-allocate write A.
   * - 4
     - Stash meeting a read miss
     - NPU: read A, read A. ISP: stash A, partial stash A.
   * - 5
     - Partial stash over a dirty victim
     - B dirty in way 0. ISP: partial stash A, read B. NPU: read A, partial
       write B.
   * - 6
     - Clean racing writes
     - A dirty in way 0. Walker: clean A. ISP: partial write A, read B.
       NPU: write A, read A.
   * - 7
     - Refetch
     - A clean in way 0, one uncorrectable error. ISP: read A, read A.
       NPU: write A, read A.
   * - 8
     - Refetch behind a clean
     - A dirty in way 0, one uncorrectable error. Walker: clean A. ISP: read
       A. NPU: partial write A, read A.
   * - 9
     - Fill error with merged writes
     - B dirty in way 0, one fill error. ISP: read A, partial write A, read
       A. NPU: read A, read B.
   * - 10
     - All MSHRs busy
     - ISP: no-allocate write A, read B, read A. NPU: no-allocate read B,
       no-allocate write B.
   * - 11
     - No-allocate writes of one line
     - ISP: no-allocate write A, read A. NPU: no-allocate write A, read A.
   * - 12
     - Requests behind a full-line allocation
     - B dirty in way 0. ISP: stash A, read A. NPU: read B, partial write A,
       read A.
   * - 13
     - Two write-backs of one line
     - B dirty in way 0. ISP: write A, write B, write A. NPU: read B.
   * - 14
     - Lost victim read through a waiting fill
     - B dirty in way 0, may be lost. ISP: stash A, read A. NPU: read B,
       write B, read B.
   * - 15
     - Clean of the set under stashes
     - A dirty in way 0, B dirty in way 1. Walker: clean of the set. ISP:
       stash B, stash A. NPU: partial write B, read A.
   * - 16
     - Store refetch
     - A clean in way 0, one uncorrectable error. NPU: partial write A, write
       A, read A. ISP: read A, read B.
   * - 17
     - Demand merging into a prefetch
     - B dirty in way 0. Prefetch (NPU): A. ISP: read A, partial write A,
       read A. NPU: read B.
   * - 18
     - Prefetch beside a parked miss
     - Write-backs of A and B hold both MSHRs. NPU: read A. Prefetch (NPU):
       B. ISP: read B.
   * - 19
     - Prefetch over a lost victim and a failing fill
     - B dirty in way 0, may be lost, one fill error. Prefetch (ISP): A, B.
       NPU: partial write A, read B.

2 Pipeline model
================

2.1 Cycle
---------

One clock rule advances every stage. Within the cycle it takes the steps
below in this order.

1. S4 decides on the request it holds, from the tables as they stand at the
   start of the cycle and from the outcome that S5 holds. A request held in
   S5 already holds its line and, when parked for an MSHR, counts as an
   MSHR waiter. A request passing in S5 holds its line and its MSHR and no
   longer holds a place in the held list. A prefetch in S4 compares on the
   row as S5 writes it in this cycle, takes the way that S5 hits or
   replaces as busy, and chooses its victim from that row. A demand request
   in S4 compares on the row as an allocating prefetch in S5 writes it, and
   S5 keeps the way that a demand request in S4 hits (R5).
2. S1 reads the row, which returns the old row if S5 writes in this cycle.
3. S5 applies the outcome that S4 registered in the cycle before. A held
   request is replayed or parked. A passing request is serialized, and S5
   selects the victim of a miss, writes the row whole and dispatches to the
   in-flight table or the MSHR file. A fix-up turns its way valid and
   retires its MSHR.
4. The written row is forwarded to the requests in S2 to S4 and to the row
   that S1 read.
5. Every request moves one stage, the S4 outcome with it, and S1 takes one
   operation from a port, the replay queue, the park queue (oldest woken
   first), the fix-up queue, or a bubble.

Data-array completion, victim read-out, write-back, fill, fill write and
no-allocate write completion are events that happen between clocks, after
any number of cycles. The pipeline never stalls. The bypasses are the row
forwarding and the S5 outcome read by S4.

2.2 Contents
------------

The pipeline model holds the elements below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Element
     - Modelled as
   * - Stages
     - S1 to S5, each with its operation and its copy of the row
   * - Row
     - Per way: invalid, valid or fill pending, line, dirty, reader count,
       and the owner partition in the programs with PART_EN
   * - Prefetch FIFO
     - A third source of up to two prefetches in order, each of the ISP or
       the NPU partition. A prefetch is decided in S4 by the rules of the
       Microarchitecture (section 10.5) apart from poison and READ_ALLOC,
       leaves S5 without a row write when present or dropped, and otherwise
       allocates an MSHR with no target, a fill-pending way and, for a dirty
       victim, its write-back
   * - In-flight table
     - Hits, and full-line write allocations, from S5 until the data array
       completes. A full-line write that misses writes its row final in S5
       and its replace operation reads a dirty victim out before it writes
       the new line.
   * - MSHR and victim buffer
     - Allocate, bypass read, bypass write or write-back-only entry, with
       merge phase, line buffer, fill state and victim-buffer entry
   * - Replay queue
     - FIFO, re-injected in order
   * - Park queue and markers
     - Held requests in age order with reason and wake flag. The held
       requests of a line act as its replay or park marker.
   * - Fix-up queue
     - Closed MSHRs waiting to inject their fix-up
   * - Memory
     - One byte per line

2.3 Sizes
---------

The sizes of the pipeline model are listed below.

=================================  ===========================================
Item                               Value
=================================  ===========================================
Lines, sets                        2 lines in 1 set
Ways                               2
MSHRs and victim-buffer entries    2
Ports                              2, ISP mask way 0, NPU mask both ways
Prefetch source                    1 FIFO, 1 prefetch in each program that
                                   has one
Requests                           2 per port, reads and full-line writes
Reader count                       0 to 2
Data                               1 byte per line, values 0 to 5
Prefetch limits                    2 free MSHRs, caps 1 and 1, as at 2 MSHRs
Start states                       13 programs x 16 line patterns
=================================  ===========================================

2.4 Start states
----------------

Each start state is one of the programs below, with a 4-bit pattern that
moves any request to the other line.

.. list-table::
   :header-rows: 1
   :widths: 6 30 64

   * - No.
     - Case
     - Program
   * - 0
     - Back-to-back misses
     - ISP: read A. NPU: read A, write A.
   * - 1
     - Miss evicting a line that is hit
     - B dirty in way 0. ISP: read A. NPU: read B, write B.
   * - 2
     - Reader count
     - A in way 0 with 2 readers. NPU: read A, read A. ISP: read B.
   * - 3
     - Dirty bit beside a read
     - A and B clean. NPU: write A. ISP: read B, read A.
   * - 4
     - Merges while the fill closes
     - ISP: read A, write A. NPU: read A, read A.
   * - 5
     - Last free MSHR
     - One MSHR busy with a write-back of B. ISP: read B. NPU: read A,
       write A.
   * - 6
     - Write after a late read
     - B clean in way 1. ISP: write A, read A. NPU: read A, write A.
   * - 7
     - Protected way and dirty way
     - A in way 0 with 1 reader, B dirty in way 1. ISP: write B, read A.
       NPU: read A, read B.
   * - 8
     - Full-line write replacing a dirty line
     - B dirty in way 0. ISP: write A, read B. NPU: read A, write B.
   * - 9
     - Prefetch ahead of demand
     - Prefetch (NPU): A. ISP: read A. NPU: write A.
   * - 10
     - Prefetch beside a hit and a miss in S5
     - B dirty in way 0. Prefetch (ISP): A. NPU: read A. ISP: read B.
   * - 11
     - Prefetch under PART_EN
     - PART_EN set, B clean in way 0 and owned by the NPU. Prefetch (ISP):
       A. NPU: read A. ISP: write B.
   * - 12
     - Prefetch beside a parked miss
     - Write-backs of A and B hold both MSHRs. NPU: read A. Prefetch (NPU):
       B. ISP: read B.

3 Properties
============

The properties below are checked. A failed invariant, assertion or liveness
property, and a cover that is never reached, fail the run.

.. list-table::
   :header-rows: 1
   :widths: 60 22 18

   * - Property
     - Kind
     - Model
   * - A line is in at most one way
     - Invariant
     - Both
   * - A fill-pending way belongs to an active MSHR of its line, a line has
       at most one active MSHR, and a line with one is not valid in the array
     - Invariant
     - Both
   * - No victim is protected, in the in-flight table, fill pending or still
       being read out, checked from the request and MSHR tables rather than
       the row
     - Assertion at victim selection
     - Both
   * - A protected line has a reader due, and the reader count never regains
       a decrement
     - Invariant, assertion
     - Both
   * - Every read returns the last write before it in the serialization order
     - Assertion at each read response
     - Both
   * - A read of a line whose data was lost answers SLVERR, and SLVERR goes
       only to such reads and to the reads of a fill that the memory failed
     - Assertion at each read response
     - Message
   * - A lost line is never valid in the array, and in a quiet state it is in
       the poison table
     - Invariant
     - Message
   * - In a quiet state (no request, MSHR or write outstanding) the array and
       memory hold the last write of every line that is not lost, so no
       acknowledged write is lost
     - Invariant
     - Both
   * - When a walk ends, memory holds for each selected line the last write
       before the visit that handled it, unless the line was written after
       that visit
     - Assertion
     - Message
   * - Requests of one line from one port are serialized in issue order
     - Assertion at serialization
     - Both
   * - No memory response arrives that its MSHR does not expect, and no
       memory ID (MSHR for a read, write slot for a write) is reused while
       outstanding
     - Assertion
     - Message
   * - No two writes, and no write and read, of one line are outstanding at
       the memory
     - Invariant
     - Message
   * - S5 can carry out every decision of S4 (hit way, merge, free MSHR)
     - Assertion
     - Pipeline
   * - A prefetch allocates only a line that has no way, MSHR, in-flight
       entry or held request, and its victim is in its mask, not in flight,
       not fill pending, not being read out, not protected and, under
       PART_EN, invalid or of its own partition
     - Assertion at allocation
     - Both (PART_EN in the pipeline model)
   * - A prefetch that allocates leaves an MSHR free and passes no request
       parked for an MSHR, so it never takes the last MSHR that a parked
       request or a refetch needs
     - Assertion at allocation
     - Both
   * - A prefetch never replays or parks, and the MSHRs holding prefetches
       stay within the slice and partition caps
     - Invariant
     - Pipeline
   * - From every reachable state, a state in which every request has
       completed can be reached
     - Liveness
     - Both
   * - Each listed case is reached (late merge, parked write, fill waiting for
       a write, two writes of one line, bypasses, stash merge, clean race,
       refetch, store refetch, fill-error write, parks and wakes, replay
       behind a full-line allocation, victim-line fill waiting for a
       write-back not yet read out, write waiting for the write slot, two
       writes of one line in the victim buffer, fill answering for a
       poisoned write whose entry was cleared, walk revisit, walk waiting
       for a write that has left, walk ending under a full-line stash, sweep
       ending a protection, forwarding in the write cycle, same line in S4
       and S5, a same-line request in S4 behind a hold not yet applied in
       S5, a request in S4 behind the held head of its line passing in S5,
       fix-ups, demand reads and writes merged into a prefetch, a prefetch
       fill waiting for a write of its line, a prefetch replacing a dirty
       line, a failing prefetch fill, prefetches present on a fill, behind a
       held request and through the S5 bypass, an op in S4 missing on the
       line a prefetch in S5 replaces, and prefetches dropped for a poisoned
       line, for want of a victim, for want of free MSHRs and behind an MSHR
       waiter)
     - Cover
     - Both

4 Results
=========

The results below were measured by ``make model`` on the models with the
prefetcher, with one thread per model, on a machine shared with other jobs,
so the times vary by about half from run to run. The two models ran at
once (``make -C model -j2``) on a machine loaded well beyond its cores.

===============  =========  ==============  ========  ==========
Model            States     Rules fired     Time      Result
===============  =========  ==============  ========  ==========
mnd_slice_msg    656,295    1,811,367       188 s     No error
mnd_lookup_pipe  1,200,601  2,438,392       221 s     No error
===============  =========  ==============  ========  ==========

The times include the liveness proof. The pipeline model's time is from a
run beside the formal proofs, and an earlier run of the same states alone
took 151 s. Without the prefetch programs the same machine took 256 s for
the message model (608,756 states) and 145 s for the pipeline model
(995,557 states). Every cover of section 3 was reached. ``make -C model
faults`` was run on the final models, and every fault of section 7 failed as
listed.

5 Rules for the specification
=============================

The rules below were decided while writing the models or follow from a
counterexample of section 6. Each is checked by the models, and the
deliberate faults of section 7 show the checks that fail without it.

.. list-table::
   :header-rows: 1
   :widths: 6 76 18

   * - No.
     - Rule
     - Origin
   * - R1
     - A request whose line already has an older replayed or parked request
       is held behind it in the same queue. Only the oldest held request of a
       line is evaluated again, so requests of one line from one port are
       serialized in issue order.
     - Decision
   * - R2
     - Every MSHR retire and every MSHR free wakes all parked requests, and
       woken requests re-enter oldest first. When a held request is
       serialized, the next parked request of its line is woken. A request
       that parks because an older request waits for an MSHR stays awake
       while an MSHR is free, so that a wake the older request does not use
       passes down the queue.
     - Decision
   * - R3
     - A wake raised in the cycle in which S4 parks a request, or in the
       cycle in which S5 applies the park, also wakes that request.
     - C5
   * - R4
     - The conflict check in S4 treats the request in S5 as already entered
       in the in-flight table, the MSHR file and the held list. A request of
       the same line is replayed, or held behind the request in S5 when that
       one is held, and an MSHR that S5 allocates in the same cycle is not
       counted as free.
     - C1, C2
   * - R5
     - S5 never selects as victim the way that the same-set request in S4
       hits. If no other candidate exists, the miss is a bypass.
     - C3
   * - R6
     - S4 and S5 take the hit way, the line state and the candidate mask from
       the forwarded row, not from the row that S1 read.
     - Decision
   * - R7
     - An MSHR stops accepting merges, by writing its fill into the data
       array or by retiring a bypass read, only in a cycle in which S5 holds
       no request that S4 merged into it.
     - C4
   * - R8
     - Fix-up operations pass S4 without conflict checks, because the
       requests that would hold them back are parked behind the MSHR they
       retire.
     - Decision
   * - R9
     - Each line has a queue of its memory writes in creation order. A write
       is issued when it heads the queue and leaves the queue at its B. A
       fill read is issued only when the queue of its line is empty. The MSHR
       index is the memory ID of a read and the write slot that of a write,
       with at most one read per MSHR and one write per slot outstanding.
     - Decision
   * - R10
     - A miss on a line that sits in a victim-buffer entry allocates as
       usual, and only its fill read waits for the write-back's B. S4 neither
       replays nor parks it.
     - Decision
   * - R11
     - A clean visit of a dirty line takes an MSHR for its victim-buffer
       entry, marks the line clean in S5 and keeps the way in the in-flight
       table until the line has been read out. A visit that meets an MSHR of
       a selected line parks until the MSHR retires.
     - Decision
   * - R12
     - A walk ends only when every write that was queued or outstanding at
       its last visit has had its B, whether or not its line is still in the
       array.
     - C7
   * - R13
     - After a fill error the MSHR keeps matching its line, so new requests
       to the line park. The fix-up that invalidates the way is injected only
       after the victim has been read out. The merged bytes go to memory as a
       no-allocate write with their byte enables once the victim's write has
       left the victim-buffer entry, and the MSHR retires when that write is
       issued. Later fills of the line wait for its B (R9).
     - C6
   * - R14
     - The fix-up of a refetch takes the next free MSHR ahead of parked
       requests, since the read holds its line in the in-flight table until
       then. The models pass without this priority, so it serves latency
       only.
     - Decision
   * - R15
     - A full-line allocation writes its row final in S5 and holds its way in
       the in-flight table until its replace operation has written the new
       line, so requests to the line replay and the way is never a victim
       meanwhile. A dirty victim takes a write-back-only MSHR, and the
       victim's line joins its write order in S5, before the read-out.
     - C8
   * - R16
     - A write frees its victim-buffer entry and MSHR when it is issued and
       holds the write slot until its B. A write that finds the slot taken
       waits in its victim-buffer entry.
     - Decision
   * - R17
     - A fill read, and a write, of a line wait for every earlier write of
       the line, in a victim-buffer entry or in the write slot, and the
       writes of one line are issued oldest first.
     - C9, C10
   * - R18
     - Each write keeps the poison flag of its data until its B. A fill read
       takes the flag of the newest earlier write of its line, and a fill
       with the flag set, or whose line is in the poison table when it
       returns, answers SLVERR and does not allocate. A whole-line write
       clears the line's poison entry and stops a waiting write of the line
       from making one, but that write keeps its flag.
     - C11
   * - R19
     - The walk's snapshot holds the writes in victim-buffer entries and in
       the write slot. A write that is issued after the snapshot is followed
       into its slot.
     - C12
   * - R20
     - A read merged after writes into a fill that fails, by a memory error
       or by poison, answers OKAY with the merged data where the merged
       writes cover its bytes, and the fill's error otherwise.
     - Decision
   * - R21
     - A maintenance visit is a set operation and is not held behind the
       replay or park markers of a line. It replays when the way it writes
       back is in the in-flight table, joins the MSHR waiters in age order,
       and its revisit keeps its age.
     - Decision
   * - R22
     - A prefetch is decided once, in S4, by the first rule of the
       Microarchitecture (section 10.5) that applies. A present or dropped
       prefetch leaves S5 without a row write, an in-flight entry, an MSHR
       command or a place in the held list, and a line whose write-back
       awaits its B counts as absent, so the prefetch's fill waits for it.
     - Decision
   * - R23
     - S4 takes a prefetch's victim from the row as S5 writes it in the same
       cycle and treats the way that S5 hits or replaces as busy. An op in
       S4 behind an allocating prefetch compares on the row the prefetch
       writes, so it misses on the line the prefetch replaces.
     - C13, C14
   * - R24
     - The free-MSHR count of a prefetch in S4 counts the allocation that S5
       makes in the same cycle, and an op that S5 parks as an MSHR waiter in
       that cycle counts as a waiter.
     - C15, C16
   * - R25
     - A prefetch allocates only while at least pf_min_free MSHRs are free
       and no request is parked for one, so it never takes the last MSHR
       that a parked request or a refetch needs.
     - C17, C18
   * - R26
     - Under PART_EN a prefetch's candidates are the invalid ways and the
       ways of its own partition, as for a demand miss, and with none it is
       dropped.
     - C19

The merge order, the closing and retiring of an MSHR, the holding of
no-allocate writes and the per-line memory order given in the
Microarchitecture (sections 5.7 and 5.8) hold in both models, with R3 and R7
added.

6 Counterexamples
=================

Each counterexample below was found while the rule of section 5 that names it
was absent. Each is reproduced by the fault target named in the table and
becomes a directed test.

.. list-table::
   :header-rows: 1
   :widths: 5 17 42 36

   * - No.
     - Fault target
     - Stimulus and trace
     - Expected outcome
   * - C1
     - pipe-s4-line
     - Idle slice. ISP read miss to A, NPU read of A entering S1 one cycle
       later. The NPU read in S4 saw neither the MSHR nor the fill-pending
       way that the ISP read allocated in S5 that cycle, and a second way
       was allocated for A.
     - One MSHR and one fill read for A. Both reads return the memory data,
       and A is held in one way.
   * - C2
     - pipe-s4-mshr
     - All MSHRs but one are held by write-backs whose B is withheld. ISP
       read miss to B and NPU read miss to A, one cycle apart. S4 counted
       the MSHR that S5 took in the same cycle as free, and S5 had no MSHR
       for the NPU miss.
     - The NPU read parks, is woken by the first B and completes. No MSHR
       is allocated twice.
   * - C3
     - pipe-s4-hit
     - B dirty in way 0, and the ISP mask holds way 0 only. ISP read miss to
       A, NPU read of B one cycle later. S5 evicted way 0 for the ISP miss in
       the cycle in which S4 passed the NPU read as a hit on way 0.
     - The NPU read returns B's data. The ISP read returns A from memory,
       as a bypass when it meets the NPU hit in S4. No write is lost.
   * - C4
     - pipe-close
     - ISP read miss to A. NPU read of A timed to pass S4 in the cycle
       before the fill is written into the data array. The MSHR closed while
       the merged read was in S5.
     - The NPU read returns the fill data, and the fill write is one cycle
       later.
   * - C5
     - pipe-park-wake
     - B's fill is written into the data array, and an ISP write to B enters
       S1 one cycle after B's fix-up, so it parks in S4 in the cycle in which
       the fix-up retires the MSHR. The wake was lost and the write hung.
       The test sweeps the write's arrival over the cycles around the fill.
     - Every write is acknowledged and a later read of B returns it. The
       watchdog does not fire.
   * - C6
     - msg-error-read-out
     - B dirty in way 0, and the ISP mask holds way 0 only. ISP read miss to
       A evicts B, the data array is kept busy so that B is not yet read
       out, and the memory returns SLVERR for A's fill. An ISP partial write
       to A follows. The error fix-up freed way 0 while B's data was still
       in it, and the write took the way as its victim.
     - The read of A gets SLVERR. The write reaches memory with its byte
       enables after B's write-back. Later reads return the written bytes
       over A's memory data, and B's data.
   * - C7
     - msg-clean-miss
     - B dirty in way 0. A clean of B writes B back while the memory
       withholds the B response. The walk ended at once, with the write-back
       outstanding. Under the earlier completion rule the same happened to a
       clean of B that missed because an ISP miss to A had evicted B.
     - The maintenance operation completes only after B's write-back is
       acknowledged, and memory then holds B's data.
   * - C8
     - msg-replace-busy
     - B dirty in way 0, and the ISP mask holds way 0 only. ISP full-line
       write to A allocates way 0 without a fill, with B's read-out still to
       come. The next ISP full-line write, to B, found way 0 free of
       in-flight work and took it as its victim.
     - The write to B replays until A's line is in the array, then evicts A.
       Memory ends with B's new data and A's data, each written back once,
       oldest first.
   * - C9
     - msg-fill-slots
     - B dirty in way 0, and the ISP mask holds way 0 only. ISP read miss to
       A evicts B, and the data array has not read B out yet. NPU read of B
       follows. With a per-line check of the write slot alone, B's fill read
       went out before B's write-back and returned B's old memory data.
     - B's fill read waits for B's write-back to be issued and acknowledged,
       and the NPU read returns B's dirty data. The same holds for the victim
       of a full-line allocation, whose line must be in the per-line order
       from the cycle of its S5.
   * - C10
     - msg-write-order
     - A dirty in way 0, and the ISP mask holds way 0 only. ISP partial
       write miss to B evicts A (write-back 1). NPU full-line write to A
       allocates way 1 without a fill, and a clean of A writes A back again
       (write-back 2). Write-back 2 was issued first, write-back 1 after it,
       and memory was left with A's older data when the clean ended.
     - The writes of A are issued oldest first, each after the B of the one
       before, and memory holds the NPU's data.
   * - C11
     - msg-fill-poison
     - B dirty in way 0 with an uncorrectable word, and the ISP mask holds
       way 0 only. ISP full-line stash to A replaces B without a fill. NPU
       read of B misses and waits for B's write-back, and an NPU full-line
       write to B merges into that fill, so B's poison entry is never made.
       The fill found no entry and the read returned the lost data with
       OKAY.
     - The read answers SLVERR and B is not allocated from memory. A read
       merged after the full-line write returns that write's data with OKAY
       (R20), the write's bytes go to memory with their byte enables, and a
       later read of B returns them with OKAY.
   * - C12
     - msg-walk-mshr
     - B dirty in way 0, and the ISP mask holds way 0 only. ISP partial
       write miss to A evicts B, and B's write-back leaves its
       victim-buffer entry while the memory withholds its B. A clean of B
       then finds B outside the array. With a walk end that waits only for
       the writes still in victim-buffer entries, as one that waits for
       freed MSHRs would, the walk ended before the write-back's B.
     - The walk ends only after the write-back's B, and memory then holds
       B's data.
   * - C13
     - pipe-pf-s5-way
     - B dirty in way 0, and the ISP mask holds way 0 only. ISP read of B,
       and an ISP-partition prefetch of A one cycle behind it. The prefetch
       in S4 took way 0 as its victim in the cycle in which S5 passed the
       read as a hit on way 0, and replaced B under the read.
     - The prefetch is dropped for want of a victim. The read returns B's
       data, and B stays dirty in way 0.
   * - C14
     - pipe-pf-row
     - B dirty in way 0, and the ISP mask holds way 0 only. ISP-partition
       prefetch of A, and an ISP read of B one cycle behind it. The read in
       S4 hit way 0 on the row before the prefetch's S5 write replaced B.
     - The read misses, has no candidate and bypasses, and its fill read
       waits for B's write-back. It returns B's dirty data, and A is filled
       into way 0.
   * - C15
     - pipe-pf-s5-mshr
     - Idle slice, 2 MSHRs. ISP read miss to A, and a prefetch of B one
       cycle behind it. The prefetch in S4 counted both MSHRs as free while
       S5 allocated one for A, and took the last one.
     - The prefetch is dropped for want of free MSHRs. The read returns A
       from memory.
   * - C16
     - pipe-pf-s5-park
     - Both MSHRs hold write-backs of A and B whose B is withheld. NPU read
       miss to A, and a prefetch of B one cycle behind it. Both write-backs
       complete in the cycle in which S5 parks the read for an MSHR. The
       prefetch in S4 found no waiter and took an MSHR ahead of the read.
     - The prefetch is dropped as behind an MSHR waiter. The read is woken,
       allocates and returns A's written-back data.
   * - C17
     - msg-pf-min-free
     - B dirty in way 0, and the ISP mask holds way 0 only. ISP read miss to
       A evicts B, and a prefetch of B follows while B's write-back is
       outstanding. With a limit of one free MSHR the prefetch took the last
       MSHR.
     - The prefetch is dropped for want of free MSHRs. A later read of B
       allocates, waits for B's write-back and returns B's dirty data.
   * - C18
     - msg-pf-waiter
     - Both MSHRs hold write-backs of A and B. NPU read miss to A parks for
       an MSHR, both write-backs leave, and a prefetch of B arrives before
       the read is taken again. The prefetch took an MSHR ahead of the
       parked read.
     - The prefetch is dropped as behind an MSHR waiter. The read allocates
       and returns A's written-back data.
   * - C19
     - pipe-pf-part
     - PART_EN set, B clean in way 0 and owned by the NPU, and the ISP mask
       holds way 0 only. ISP-partition prefetch of A. Without the ownership
       rule the prefetch replaced the NPU's line.
     - The prefetch is dropped for want of a victim, and B stays in way 0
       with the NPU as owner.

7 Deliberate test faults
========================

``make -C model faults`` applies each fault below with sed to a copy of its
model in ``BUILD_DIR`` and passes only if the copy fails with the listed
message, which is the invariant or error text of the model. The faults are tests of the checks and are not part of the models.

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - Fault target
     - Change
     - Reported failure
   * - msg-fill-order
     - Fill read issued without waiting for earlier writes of its line
     - invariant "no read and write of one line outstanding at memory"
       (before program 18 was added, the shortest trace ended in "read
       returned data other than the last write before it")
   * - msg-write-order
     - Write-back issued without heading its line's write queue
     - clean completed while memory held stale data
   * - msg-merge-order
     - Writes merge after a late read
     - read returned data other than the last write before it
   * - msg-clean-miss
     - Walk ends with an empty snapshot, waiting for no write
     - clean completed while memory held stale data
   * - msg-error-read-out
     - Fill-error fix-up before the victim is read out
     - victim is fill pending or still being read out
   * - msg-walk-mshr
     - Walk snapshot holds victim-buffer entries only, not the write slot
     - clean completed while memory held stale data
   * - msg-fill-poison
     - Fill ignores the poison flag of the earlier write of its line
     - read of a lost line answered OKAY
   * - msg-fill-slots
     - Fill read waits only for the write slot, not for victim-buffer
       entries
     - read returned data other than the last write before it
   * - msg-replace-busy
     - Full-line allocation not held in the in-flight table during its
       replace operation
     - victim is fill pending or still being read out
   * - pipe-forward-s1
     - No forwarding to the request whose array read is in the write cycle
     - fill-pending line chosen as victim
   * - pipe-s4-line
     - S4 ignores the line of the request in S5
     - fill-pending line without its MSHR in S4 (before program 9 was
       added, the shortest trace ended in "second allocation of a line")
   * - pipe-s4-mshr
     - S4 counts the MSHR taken in S5 as free
     - S5 has no MSHR for a miss passed by S4
   * - pipe-s4-hit
     - S5 may evict the way that S4 hits
     - S5 cannot carry out a hit decided in S4
   * - pipe-close
     - MSHR closes with a merge in S5
     - S5 cannot carry out a merge decided in S4
   * - pipe-park-wake
     - Wake in the park cycle lost
     - liveness property "every request completes" violated
   * - pipe-s5-hold
     - S4 ignores the hold of a same-line request in S5
     - same-line requests from one port serialized out of order
   * - msg-pf-min-free
     - Prefetch limit of one free MSHR instead of two
     - prefetch took the last free MSHR
   * - msg-pf-waiter
     - Prefetch ignores a request parked for an MSHR
     - prefetch took an MSHR ahead of a parked request
   * - pipe-pf-s5-way
     - Prefetch in S4 ignores the way that S5 hits or replaces
     - victim has a data-array operation in flight
   * - pipe-pf-part
     - Prefetch candidates without the PART_EN ownership rule
     - prefetch evicted a line of another partition
   * - pipe-pf-s5-mshr
     - Prefetch in S4 ignores the MSHR that S5 allocates
     - prefetch took the last free MSHR
   * - pipe-pf-s5-park
     - Prefetch in S4 ignores an op that S5 parks as an MSHR waiter
     - prefetch took an MSHR ahead of a parked request
   * - pipe-pf-row
     - Op in S4 does not compare on the row that a prefetch in S5 writes
     - S5 cannot carry out a hit decided in S4

All twenty-three faults fail as listed. The shortest traces of
msg-fill-order and pipe-s4-line now start from a prefetch program and end in
an earlier check of the same rule. Removing the oldest-first MSHR rule or the
refetch priority makes no check fail, because the liveness property does not
cover starvation (section 8).

8 Left out
==========

The message model leaves out the following.

- Other sets and set conflicts. The poison table has an entry per line and
  never fills, so POISON_FULL is not modelled.
- Partition ownership and isolation. Way masks are fixed per port.
- Reader counts above 1 and epoch ages. There is one epoch boundary per run,
  MAX_AGE is 1, and the aging sweep visits the one set atomically.
- Uncorrectable errors on dirty lines other than one lost victim per run, in
  merges, in MSHR line buffers and in tag entries, scrub, and memory errors on
  writes. The lost victim is decided when it is evicted, since the models
  cannot tell that from its read-out finding the error.
- Invalidate, clean-invalidate, walks by partition or set and way, reclaim
  and region remap. The walker issues one clean of a line or of the set.
- The limit of four merged reads, which this size does not reach.
- More than one write slot. The one slot stands for the slice's table of
  lines awaiting B whatever its size, so that a write can find it full, and
  the memory never holds two writes at once, so the reordering of writes with
  different IDs is not exercised. The order of
  writes is checked through the order in which they are issued and the data
  left in memory.
- The line pattern of the fifth request of a program, and of the fourth in
  programs 2, 6 and 9, which are cut to keep the run under five minutes.
- The store-refetch rows and their back-pressure on the hit queue, which are
  a resource limit and not an ordering rule.
- Reorder buffers, response queues and AXI ID rules at the requester ports.
  Responses are checked where the slice produces them.
- Separate commit and response of one memory request, and more than one
  memory port.
- For prefetches, the slice and partition caps, the READ_ALLOC drop, the
  region drop, the FIFO time-out, generations, the mark and the fill's RRPV.
  At 2 MSHRs pf_min_free is 2, so a second prefetch is always dropped for
  want of free MSHRs before a cap is reached, and the caps are left to the
  MSHR proof. A prefetch's partition selects only its way mask.
- Cycle timing of the MSHR release. The arrival of both fill beats closes
  the entry to merges in one step, and the fill write into the array and the
  fill-done fix-up follow as steps of their own, so the cycle in which a
  merge decided before the close is still in S5 is not seen. That cycle is
  covered by the MSHR checker and the race tests. The victim-read and
  fill-write ports of the data array, and which pair each uses, are timing
  and not modelled.

The pipeline model leaves out the following.

- Partial-beat read-modify-write, stash writes, cleans, refetches and error
  fix-ups, which the message model covers.
- The release of a write-back at its issue. The write-back is one event
  that writes memory and frees the MSHR.
- The choice of the victim in S4. S4 passes a full-line write miss only when
  an MSHR is free, although only a dirty victim takes one, and S5 chooses the
  victim.
- Stash protection other than preloaded reader counts.
- SECDED in S2. S2 and S3 carry the row, since S4 and S5 work on the
  forwarded row (R6).
- Scheduler priorities and aging. Any ready source or a bubble may be
  injected in any cycle.
- Limits on the in-flight table and the queues.
- For prefetches, the poison and READ_ALLOC drops, which the message model
  and the victim proof cover, the caps, for the reason given for the message
  model, the rule that the FIFO is offered only when no other operation is
  eligible, and the mark, usefulness and RRPV of the fill. One prefetch per
  program is issued, and PART_EN is set only in program 11. With two lines a
  prefetch whose line is absent finds at most one valid way, so the
  ownership rule matters only where the invalid way is outside the mask.

Both models check that every request can complete from every reachable state.
They do not check that the scheduler's choices make it complete, so
starvation and the latency bounds are left to simulation and the formal
proofs.
