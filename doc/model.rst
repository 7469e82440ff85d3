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
two lines and two ways.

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
   * - Maintenance walker
     - A third requester that issues one clean
   * - Serialization point
     - One atomic step per request that replays, parks, merges, hits,
       allocates or bypasses it. The order of these steps is the
       serialization order.
   * - Replay and park
     - One list in age order, with the reason and a wake flag per entry
   * - Tag and state row
     - Per way: invalid, valid or fill pending, line, dirty and protected
   * - In-flight table
     - Hits from serialization until the data array completes, and the way
       of a clean until it is read out
   * - MSHR
     - Allocate, bypass read, bypass write or clean entry, with merge phase,
       line buffer and byte enables, fill state, victim-buffer entry and
       no-allocate write
   * - Write order
     - One queue per line of the memory writes in creation order
   * - Memory port
     - One read and one write channel per MSHR, with the MSHR index as ID
   * - Memory
     - Commits and answers outstanding requests in any order. A fill may
       return SLVERR.
   * - Data
     - Two bytes per line. Each write carries a value of its own, and a
       partial write writes byte 0 only.

Request kinds are read, no-allocate read, full and partial write,
no-allocate write, full and partial stash, and clean. A full-line write or
stash that allocates skips the fill read. A victim is chosen among the
candidates of the requester's mask, invalid ways first, and any valid
candidate otherwise, so every replacement order is covered. A read hit on a
clean line may find an uncorrectable error and become a refetch. A stash
protects its line with a reader count of 1, a later NPU read releases it,
and protection may also expire at any time as the aging sweep would end it.
Each response of the memory is checked against the state of its MSHR, and a
response that the state does not expect is an error.

1.2 Sizes
---------

The sizes of the message model are listed below.

=================================  ===========================================
Item                               Value
=================================  ===========================================
Lines, sets                        2 lines in 1 set
Ways                               2
MSHRs and victim-buffer entries    2
Requesters                         2 ports, 1 maintenance walker
Requests                           3 per port, 1 clean
Data                               2 bytes per line, values 0 to 7
Errors per run                     1 clean-line uncorrectable, 1 fill error
Start states                       12 programs x 32 line patterns
=================================  ===========================================

1.3 Start states
----------------

Each start state is one of the programs below. A 5-bit pattern moves any
request of the program to the other line, which gives 384 start states.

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

2 Pipeline model
================

2.1 Cycle
---------

One clock rule advances every stage. Within the cycle it takes the steps
below in this order.

1. S4 decides on the request it holds, from the tables as they stand at the
   start of the cycle.
2. S1 reads the row, which returns the old row if S5 writes in this cycle.
3. S5 selects the victim of a miss, writes the row whole and dispatches to
   the in-flight table or the MSHR file. A fix-up turns its way valid and
   retires its MSHR.
4. The written row is forwarded to the requests in S2 to S4 and to the row
   that S1 read.
5. The S4 decision is applied. The request is serialized, replayed or parked.
6. Every request moves one stage, and S1 takes one operation from a port, the
   replay queue, the park queue (oldest woken first), the fix-up queue, or a
   bubble.

Data-array completion, victim read-out, write-back, fill, fill write and
no-allocate write completion are events that happen between clocks, after
any number of cycles. The pipeline never stalls, and the only bypass is the
row forwarding.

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
     - Per way: invalid, valid or fill pending, line, dirty and reader count
   * - In-flight table
     - Hits from S5 until the data array completes
   * - MSHR and victim buffer
     - Allocate, bypass read or bypass write entry, with merge phase, line
       buffer, fill state and victim-buffer entry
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
Requests                           2 per port, reads and full-line writes
Reader count                       0 to 2
Data                               1 byte per line, values 0 to 5
Start states                       8 programs x 16 line patterns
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
   * - In a quiet state the array and memory hold the last write of every
       line, so no acknowledged write is lost
     - Invariant
     - Both
   * - A completed clean leaves the data of the last write before it in memory
     - Assertion
     - Message
   * - Requests of one line from one port are serialized in issue order
     - Assertion at serialization
     - Both
   * - No memory response arrives that its MSHR does not expect, and no
       memory ID is reused while outstanding
     - Assertion
     - Message
   * - No two writes, and no write and read, of one line are outstanding at
       the memory
     - Invariant
     - Message
   * - S5 can carry out every decision of S4 (hit way, merge, free MSHR)
     - Assertion
     - Pipeline
   * - From every reachable state, a state in which every request has
       completed can be reached
     - Liveness
     - Both
   * - Each listed case is reached (late merge, parked write, fill waiting for
       a write, two writes of one line, bypasses, stash merge, clean race,
       refetch, fill-error write, parks and wakes, forwarding in the write
       cycle, same line in S4 and S5, fix-ups)
     - Cover
     - Both

4 Results
=========

The results below were measured by ``make model`` on one core.

===============  =========  ==============  ========  ==========
Model            States     Rules fired     Time      Result
===============  =========  ==============  ========  ==========
mnd_slice_msg    697,316    1,815,720       89 s      No error
mnd_lookup_pipe  708,944    1,467,283       55 s      No error
===============  =========  ==============  ========  ==========

The times include the liveness proof. Generating and compiling the two
verifiers takes about 35 s more, and the whole of ``make model`` took 2 min
57 s.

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
     - A wake raised in the cycle in which S4 parks a request also wakes that
       request.
     - C5
   * - R4
     - The conflict check in S4 treats the request in S5 as already entered
       in the in-flight table and the MSHR file. A request of the same line
       is replayed, and an MSHR that S5 allocates in the same cycle is not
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
       index is the memory ID, with at most one read and one write
       outstanding per MSHR.
     - Decision
   * - R10
     - A miss on a line that sits in a victim-buffer entry allocates as
       usual, and only its fill read waits for the write-back's B. S4 neither
       replays nor parks it.
     - Decision
   * - R11
     - A clean of a dirty line takes an MSHR for its victim-buffer entry,
       marks the line clean in S5 and keeps the way in the in-flight table
       until the line has been read out. It completes at the write-back's B.
       A clean that meets an MSHR of its line parks until the MSHR retires.
     - Decision
   * - R12
     - A clean whose line is not in the array completes only when no memory
       write of the line is queued or outstanding, and parks otherwise.
     - C7
   * - R13
     - After a fill error the MSHR keeps matching its line, so new requests
       to the line park. The fix-up that invalidates the way is injected only
       after the victim has been read out. The merged bytes go to memory as a
       no-allocate write with their byte enables after the victim's
       write-back has received its B, and the MSHR retires at the B of that
       write.
     - C6
   * - R14
     - The fix-up of a refetch takes the next free MSHR ahead of parked
       requests, since the read holds its line in the in-flight table until
       then. The models pass without this priority, so it serves latency
       only.
     - Decision

The merge order, the closing and retiring of an MSHR, the holding of
no-allocate writes and the per-line memory order given in the
Microarchitecture (sections 5.6 and 5.7) hold in both models, with R3 and R7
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
     - B dirty in way 0, and the ISP mask holds way 0 only. ISP partial
       write miss to A evicts B, and a clean of B follows while the memory
       withholds the B response of B's write-back. The clean missed and
       completed with the write-back outstanding.
     - The maintenance operation completes only after B's write-back is
       acknowledged, and memory then holds B's data.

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
     - read returned data other than the last write before it
   * - msg-write-order
     - Write-back issued without heading its line's write queue
     - no two writes of one line outstanding at memory
   * - msg-merge-order
     - Writes merge after a late read
     - read returned data other than the last write before it
   * - msg-clean-miss
     - Clean that misses completes with a write of its line outstanding
     - clean completed while memory held stale data
   * - msg-error-read-out
     - Fill-error fix-up before the victim is read out
     - victim is fill pending or still being read out
   * - pipe-forward-s1
     - No forwarding to the request whose array read is in the write cycle
     - fill-pending line chosen as victim
   * - pipe-s4-line
     - S4 ignores the line of the request in S5
     - second allocation of a line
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

All eleven faults fail as listed. Removing the oldest-first MSHR rule or the
refetch priority makes no check fail, because the liveness property does not
cover starvation (section 8).

8 Left out
==========

The message model leaves out the following.

- Other sets, so the poison table and set conflicts are not modelled.
- Partition ownership and isolation. Way masks are fixed per port.
- Reader counts above 1 and epoch ages. Protection expiry is a free event.
- Uncorrectable errors on dirty lines, in merges and in tag entries, scrub,
  and memory errors on writes.
- Invalidate, clean-invalidate, walks by range, partition or set and way,
  epochs and region remap. The walker issues one clean.
- The limit of four merged reads, which this size does not reach.
- Reorder buffers, response queues and AXI ID rules at the requester ports.
  Responses are checked where the slice produces them.
- Separate commit and response of one memory request, and more than one
  memory port.

The pipeline model leaves out the following.

- Partial-beat read-modify-write, stash writes, cleans, refetches and error
  fix-ups, which the message model covers.
- Stash protection other than preloaded reader counts.
- SECDED in S2. S2 and S3 carry the row, since S4 and S5 work on the
  forwarded row (R6).
- Scheduler priorities and aging. Any ready source or a bubble may be
  injected in any cycle.
- Limits on the in-flight table and the queues.

Both models check that every request can complete from every reachable state.
They do not check that the scheduler's choices make it complete, so
starvation and the latency bounds are left to simulation and the formal
proofs.
