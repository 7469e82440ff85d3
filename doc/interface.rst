==================================
Minden-LLC Interface Specification
==================================

1 Overview
==========

Minden-LLC is a memory-side last-level cache for an autonomous-driving
perception SoC. It is placed between the SoC's coherent interconnect and the
LPDDR controllers, keeps no coherence state, and is the ordering point for
every address it serves. Four AXI4 requester ports (camera ISP, NPU, CPU
cluster, and a bulk port shared by the GPU and DMA) reach eight cache slices,
and four AXI4 memory ports reach the LPDDR controllers. Software configures
the block and reads its counters and error log over APB4. One level interrupt
is driven out.

The full-size cache holds 4 MiB in eight slices of 512 sets by 16 ways of
64-byte lines. Each transaction is assigned to one of eight partitions by its
AxQOS and a partition ID in AxUSER. A partition has its own way mask,
allocation policy, latency class and stash settings. With partitioning on, the
way masks are also an isolation boundary, and no request of one partition
evicts a line of another. An ISP write can stash a line, which allocates it
and protects it from eviction until the NPU has read it.

The whole block runs on one clock (clk, 384 MHz target) with one synchronous
active-low reset (rst_n). There is no clock-domain crossing inside the block.

1.1 Builds
----------

The top module mnd_llc is built in the three configurations below. This
document holds for all three unless a build is named. The
full build is the product and is timed by make synth. The layout build is
taken through place and route by make pnr. The single build joins one port to
one slice and one memory port.

=================  ==========  ==========  ==========
Parameter          Full        Layout      Single
=================  ==========  ==========  ==========
NUM_PORTS          4           4           1
NUM_SLICES         8           2           1
NUM_MEM_PORTS      4           1           1
NUM_SETS           512         64          512
NUM_WAYS           16          16          16
NUM_MSHRS          32          32          32
Capacity           4 MiB       128 KiB     512 KiB
=================  ==========  ==========  ==========

1.2 Fixed values
----------------

The values below are the same in all builds.

==============================================  ==============================
Item                                            Value
==============================================  ==============================
Physical address                                40 bits
Data width, requester and memory ports          256 bits
Line                                            64 bytes, two 256-bit beats
Partitions                                      8
Address regions                                 16
Latency classes                                 3 (critical, real-time, bulk)
Outstanding transactions per requester port     64 reads and 32 writes
Reorder buffer per requester port               64 lines
AXI ID, requester ports                         8 bits
AXI ID, memory ports                            9 bits
AxUSER, requester ports                         6 bits
APB4 address and data                           16 bits and 32 bits
==============================================  ==============================

1.3 Address functions
---------------------

A line address is addr[39:6], written line[33:0] below, so line[i] is
addr[i+6]. The set index of a line is line[log2(NUM_SETS)-1:0] and its tag is
the line address shifted right by log2(NUM_SETS). The slice and the memory
port of a line are given by the two functions in this section.

**Slice.** When the line's 4 KiB page (addr[39:12]) lies inside an enabled
entry of the active region table (START <= page <= LIMIT), the entry with the
lowest index decides. If that entry is pinned, the line belongs to the entry's
SLICE, of which the block uses the low log2(NUM_SLICES) bits. In all other
cases the line belongs to its hashed slice, an XOR fold of the 34 line-address
bits into k = log2(NUM_SLICES) bits::

    slice[j] = XOR of line[i] for all i in 0..33 with (i mod k) == j

    eight slices:  slice[0] = addr[6] ^ addr[9]  ^ addr[12] ^ ... ^ addr[39]
                   slice[1] = addr[7] ^ addr[10] ^ addr[13] ^ ... ^ addr[37]
                   slice[2] = addr[8] ^ addr[11] ^ addr[14] ^ ... ^ addr[38]
    two slices:    slice[0] = XOR of addr[39:6]
    one slice:     slice    = 0

An enabled entry that is not pinned selects the hashed slice, and it hides
higher-numbered entries for the pages it covers.

**Memory port.** The memory port of a line is a fixed function of its
address. It does not depend on the region table, so a line always reaches the
same LPDDR controller whichever slice holds it. With k = log2(NUM_MEM_PORTS),
it is an XOR fold of addr[39:8], which interleaves the memory ports on 256-byte
blocks::

    port[j] = XOR of line[i] for all i in 2..33 with ((i - 2) mod k) == j

    four ports:    port[0] = addr[8] ^ addr[10] ^ ... ^ addr[38]
                   port[1] = addr[9] ^ addr[11] ^ ... ^ addr[39]
    one port:      port    = 0

2 Ports
=======

The top has flat ports. Signals of the requester and memory ports are packed
arrays indexed by port number, for example
``input logic [NUM_PORTS-1:0][39:0] s_araddr`` and
``output logic [NUM_MEM_PORTS-1:0] m_arvalid``. The widths below are per port.

2.1 Clock, reset and interrupt
------------------------------

The block has one clock, one reset and one interrupt output.

==========  =========  =====  ================================================
Port        Direction  Width  Description
==========  =========  =====  ================================================
clk         in         1      Clock of all logic, APB4 included
rst_n       in         1      Synchronous reset, active low (section 10)
irq         out        1      Interrupt, level, active high (section 8.4)
==========  =========  =====  ================================================

The block's inputs are timed as arriving at a fifth of the clock period and
its outputs as taken at four fifths. The units of the block are timed one by
one, so the chip must keep the wire delay and the clock skew between two
units within 130 ps together for setup, and the clock skew within 20 ps at
the fast corner for hold (``doc/architecture.rst`` section 9.5).

2.2 Requester ports
-------------------

Each requester port is an AXI4 slave with the signals below (prefix ``s_``).
By convention port 0 serves the ISP, port 1 the NPU, port 2 the CPU cluster
and port 3 the bulk GPU and DMA traffic. The hardware treats the four ports
alike, and the roles are set by the QoS maps and partition settings.

============  =========  =====  ==============================================
Signal        Direction  Width  Use
============  =========  =====  ==============================================
s_awid        in         8
s_awaddr      in         40
s_awlen       in         8
s_awsize      in         3      1 to 32 bytes
s_awburst     in         2      FIXED, INCR or WRAP
s_awlock      in         1      Served as a normal access
s_awcache     in         4      Ignored
s_awprot      in         3      Ignored
s_awqos       in         4      Partition lookup
s_awuser      in         6      Section 2.3
s_awvalid     in         1
s_awready     out        1
s_wdata       in         256
s_wstrb       in         32
s_wlast       in         1      Not used (section 3.2)
s_wvalid      in         1
s_wready      out        1
s_bid         out        8
s_bresp       out        2      Always OKAY
s_bvalid      out        1
s_bready      in         1
s_arid        in         8
s_araddr      in         40
s_arlen       in         8
s_arsize      in         3      1 to 32 bytes
s_arburst     in         2      FIXED, INCR or WRAP
s_arlock      in         1      Served as a normal access
s_arcache     in         4      Ignored
s_arprot      in         3      Ignored
s_arqos       in         4      Partition lookup
s_aruser      in         6      Section 2.3
s_arvalid     in         1
s_arready     out        1
s_rid         out        8
s_rdata       out        256
s_rresp       out        2      OKAY, SLVERR or DECERR
s_rlast       out        1
s_rvalid      out        1
s_rready      in         1
============  =========  =====  ==============================================

2.3 AxUSER
----------

AxUSER carries the partition ID and, on writes, the stash request. The fields
are listed below.

==========  ========  ========================================================
Bits        Channel   Field
==========  ========  ========================================================
[2:0]       AR, AW    Partition ID, used with AxQOS for the partition lookup
[3]         AW        Stash hint
[5:4]       AW        Reader count of a stash, 1 to 3 (0 means unprotected)
[5:3]       AR        Ignored
==========  ========  ========================================================

2.4 Memory ports
----------------

Each memory port is an AXI4 master with the signals below (prefix ``m_``).
The memory ports carry no USER signals.

============  =========  =====  ==============================================
Signal        Direction  Width  Use
============  =========  =====  ==============================================
m_awid        out        9      {slice, write slot} (section 4.2)
m_awaddr      out        40     Line aligned
m_awlen       out        8      Always 1
m_awsize      out        3      Always 5
m_awburst     out        2      Always INCR
m_awlock      out        1      Always 0
m_awcache     out        4      Always 4'b0011
m_awprot      out        3      Always 3'b000
m_awqos       out        4      Always 0
m_awvalid     out        1
m_awready     in         1
m_wdata       out        256
m_wstrb       out        32     Byte enables of the line
m_wlast       out        1      On the second beat
m_wvalid      out        1
m_wready      in         1
m_bid         in         9
m_bresp       in         2
m_bvalid      in         1
m_bready      out        1      High out of reset (section 4.2)
m_arid        out        9      {slice, MSHR}
m_araddr      out        40     Line aligned
m_arlen       out        8      Always 1
m_arsize      out        3      Always 5
m_arburst     out        2      Always INCR
m_arlock      out        1      Always 0
m_arcache     out        4      Always 4'b0011
m_arprot      out        3      Always 3'b000
m_arqos       out        4      Always 0
m_arvalid     out        1
m_arready     in         1
m_rid         in         9
m_rdata       in         256
m_rresp       in         2
m_rlast       in         1
m_rvalid      in         1
m_rready      out        1      High out of reset (section 4.2)
============  =========  =====  ==============================================

2.5 APB4
--------

The register file is an APB4 slave on clk with the signals below.

==========  =========  =====  ================================================
Signal      Direction  Width  Use
==========  =========  =====  ================================================
paddr       in         16     Byte address, bits [1:0] must be zero
psel        in         1
penable     in         1
pwrite      in         1
pwdata      in         32
pstrb       in         4      Bytes with PSTRB low are not written
pprot       in         3      PPROT[1] == 0 is a secure access, PPROT[0] and
                                PPROT[2] are ignored
prdata      out        32
pready      out        1      High in every access phase out of reset
pslverr     out        1      Section 11.1
==========  =========  =====  ================================================

3 Requester port behaviour
==========================

3.1 Acceptance
--------------

A port raises ARREADY and AWREADY only when the block accepts new
transactions (STATUS.INIT_DONE set and no region remap holding the ports) and
the port is below its limits. A read is outstanding from its AR handshake to
its last R handshake, and a write from its AW handshake to its B handshake.
Each port holds at most 64 reads and 32 writes outstanding. Either ready is
low while the port's address register still holds a transaction, which is
the case while its class queue (four transactions) is full or while it waits
under the latency-class rule of section 3.6. ARREADY and AWREADY depend only
on the port's own state, never on the address-channel payload.
WREADY can stay low until the write's AW has been accepted, so a master must
not wait for WREADY before presenting AW.

3.2 Bursts and line requests
----------------------------

All burst types (FIXED, INCR, WRAP), all lengths the type allows and all
sizes from 1 to 32 bytes are served, aligned or unaligned. A burst must not cross
a 4 KiB boundary, as AXI4 requires. The port does not check this, and the
result of a burst that crosses one is undefined.

The port splits each burst into line requests. Consecutive transfers of the
burst that fall in one line form one line request. An INCR burst therefore
gives one request per line it touches, a FIXED burst gives one request for
all its transfers, and a WRAP burst gives one request per line in wrap order
(a WRAP burst over two lines that starts in the middle of the second line
gives three requests, two of them to the second line). Each line request
carries the beats of the line it needs, and is performed atomically in its
slice. A burst that touches several lines is not atomic, and its line
requests are served independently, possibly in different slices.

A write line request is issued once all W beats of its line have been
accepted. It writes the bytes whose WSTRB bit is set in its transfers. When
several transfers of one request write the same byte (a FIXED burst), the
last of them wins.

Each R transfer carries the whole 256-bit beat of the line that contains the
transfer's address, as read at the line request's serialization point.
Byte lanes outside the transfer carry the rest of that beat.

A write line request is issued also when none of its transfers has a WSTRB
bit set. It is a partial write, never a full-line write, and is served like
any other. It is serialized, counted and acknowledged, a miss in a partition
that allocates writes fetches the line and allocates it, and a hit changes no
byte.

The port does not check reserved or inconsistent values, and serves them as
follows. AxBURST 2'b11 is served as INCR, and an AxSIZE above 5 as 5 (32
bytes). WLAST is not used, because the port takes the end of each write burst
from AWLEN, so a WLAST that does not match AWLEN has no effect.

3.3 Attributes
--------------

AxLOCK is ignored and an exclusive access is served as a normal access with
OKAY, so an exclusive sequence always reports failure to its master. AxCACHE is
ignored, and all accesses are cacheable under the allocation policy of its
partition. A write response means the write is visible to all later accesses
through the block, whatever AWCACHE says, because the block is the ordering
point for its addresses. AxPROT is ignored for data, since partitioning is by
partition ID. AxQOS is used only for the partition lookup (section 6.1), and
scheduling follows the partition's latency class.

3.4 Read responses
------------------

R transfers of one ARID are returned in AR order, with RLAST on the last
transfer of each burst. Transactions with different IDs are interleaved only
at line-request boundaries. The transfers of one transaction that belong to
one line request are returned in consecutive R handshakes of the port, with
no transfer of another ID between them.

RRESP is given per transfer, and RDATA is undefined when RRESP is not OKAY.
The responses are listed below.

===========  =================================================================
RRESP        Cause
===========  =================================================================
OKAY         Normal completion, including a refetch after a clean-line error
SLVERR       Uncorrectable data error in a dirty line (section 9)
SLVERR       The line is in its slice's poison table (section 8.3)
SLVERR       The memory returned SLVERR on the fill beat the transfer uses
DECERR       The memory returned DECERR on the fill beat the transfer uses
===========  =================================================================

EXOKAY is returned only when the memory answers a fill with EXOKAY (section
4.4).

3.5 Write responses
-------------------

BVALID for a write is raised once all W beats of the burst have been accepted
and all line requests of the burst have been serialized in their slices. The B
responses of one AWID are returned in AW order. BRESP is always OKAY. A write
is acknowledged at its serialization point, before any memory operation of
its line, so errors found later are reported through the error log and the
interrupt (section 9).

Once a master has received B for a write, any read accepted after that on
any port returns the written bytes or newer data. The data of a read is fixed
at the serialization point of each of its line requests.

3.6 Same-ID rules and latency classes
-------------------------------------

A transaction takes the latency class of its partition (section 6.6). All
transactions with one ID on one channel must share a class. An AR (AW) whose
ID has outstanding reads (writes) of another class is accepted into the port's
address register and waits there until those have completed. No later AR (AW)
of that port is accepted while it waits.

Each port keeps one line-request queue per latency class, from the burst
splitter through the router to the slice. A request of one class therefore
never waits for a queue entry or a credit held by another class of the same
port. Within one class and channel, a port issues line requests in the order
its transactions were accepted, and the router keeps the order of one port
and one class towards each slice. Two line requests of one port, one class
and one line are therefore serialized in issue order. In particular, writes
with one AWID to one line are serialized in AW order, and reads with one ARID
to one line in AR order. The order between classes and between channels is
free.

4 Memory port behaviour
=======================

4.1 Operations
--------------

Each memory port reads and writes whole lines. The operations are fill reads
(a line for a miss or for a bypass read), write-backs (a dirty victim, or a
dirty line written by a clean operation), no-allocate writes (a write miss
that does not allocate, whole or partial) and fill-error writes (the merged
bytes of a failed fill, section 5.2). Each operation is one burst with the
fixed attributes of section 2.4. ARADDR and AWADDR are the line address with
bits [5:0] zero. A write has two W beats. Write-backs set all WSTRB bits.
No-allocate and fill-error writes carry their byte enables, and a beat with no
byte enable set is still sent, with WSTRB zero.

4.2 IDs
-------

The AXI ID of a fill read is {slice index, MSHR index}, and that of a write
is {slice index, write slot}, with the slice in bits [8:6], the slot in bits
[5:0] and the MSHR in bits [4:0] with bit 5 zero. A write takes one of the
slice's 64 write slots when its AW is issued and gives it back at its B. One MSHR of each slice is kept for
refetches after an uncorrectable error, so requests, prefetches and
maintenance visits hold at most NUM_MSHRS - 1 MSHRs of a slice at once, and
prefetches at most a quarter of them (section 6.9). Bits that a build does not use are
zero. At any time each ID has at most one read and at most one write
outstanding on each memory port. The memory may return R and B in any order
across IDs and may interleave the R beats of different IDs. Each memory port
has one register for R and one for B. RREADY (BREADY) is high out of reset
while that register is empty or is emptied in the cycle, and it is low only
while the register holds a beat (response) that waits because other memory
ports deliver to the same slice. Every fill has its line buffer reserved and
the slices take the memory ports in turn, so RREADY and BREADY are never low
for more than NUM_MEM_PORTS - 1 consecutive cycles, and never low with one
memory port. AR, AW and W follow the memory's
backpressure, and write data never waits behind read traffic.

4.3 Per-line order
------------------

Every memory operation of a line (fill read, write-back, no-allocate write,
fill-error write) is issued only after all earlier memory writes of the same
line have received their B, and the writes of one line are issued in the
order in which the slice created them. Together with the fixed memory-port
function, this keeps two writes of one line from being in flight at once. The
memory may therefore commit writes of different IDs in any order. No write of
a line is issued while a fill read of that line is outstanding. Requests of
the line merge into the read's MSHR or wait for it, and the MSHR issues its
own fill-error write only after the read's last R beat.

A slice has at most 32 fill reads and 64 writes outstanding. A write frees
its MSHR and victim-buffer entry inside the slice when its last W beat has
been sent, and the slice keeps its line in the write slot until the B, so the
operations that follow it on that line still wait for the B. Writes that
wait for a free write slot take one in the order in which the slice created
them, oldest first.

4.4 Memory responses
--------------------

OKAY is the normal response. SLVERR or DECERR on a fill read is a fill error,
and SLVERR or DECERR on a write is lost data (section 9). EXOKAY is not
expected, since ARLOCK and AWLOCK are always 0. The block handles it as OKAY,
except that a read transfer that uses an R beat answered EXOKAY returns
EXOKAY.

Each memory port checks every R beat and B against the operations it has
outstanding. A read ID is outstanding from the cycle after its AR handshake
until its second R beat is taken, and a write ID from the cycle after its AW
handshake until its B is taken. Reads and writes are tracked apart, so a read
and a write with the same ID number are different operations. A read ID with
bit 5 set, or with a slice or MSHR index that the build does not have, is
never outstanding, and neither is a write ID outside the build's slices.

An R beat or B whose ID is not outstanding when it is taken is dropped. RREADY
and BREADY behave as for any other response, so the beat or response is
accepted, but it reaches no MSHR or write slot. The beats of an outstanding
read are counted by the port, and the first is passed to the slice as the
first beat and the second as the last, whatever RLAST says. A beat whose RLAST
differs from that count (set on the first beat or clear on the second) is
passed on all the same. A third beat of a read finds its ID no longer
outstanding and is dropped.

Each dropped response and each RLAST that differs from the count is an error
of kind MEM_RESP (sections 8.2 and 8.4). A memory port reports it in the
cycle after the beat or response is taken. The operation whose response was
dropped never completes, and its MSHR or write slot stays busy until the
block is reset, so software treats MEM_RESP as fatal and resets the block.

The check cannot tell a late duplicate from the response of a newer operation
that has taken the same ID. A response whose ID is outstanding is taken as
that operation's, so a duplicate beat or B that arrives after its ID was
issued again completes the newer operation with the older one's data or
status, and the newer operation's own response is then dropped and reported.
AXI gives the block no means to tell the two apart.

5 Ordering
==========

5.1 Serialization
-----------------

Each slice serializes the line requests it serves. A request is serialized
when it leaves stage S4 of the slice's lookup pipeline without being replayed
or parked, and each slice has one serialization order. A line belongs to one
slice at a time, so this order is the order of all requests to the line.
A line request is performed atomically at its serialization point. A read
returns, for each byte, the value of the last write to that byte before it in
the order, or the memory's content if there is none. A write is visible to
all requests serialized after it.

The serialization record of section 5.3 shows this order to a testbench, and
the outcomes below are stated in its terms.

5.2 Cases
---------

The table below gives the outcome wherever requests can meet on one address
or one resource, or states that the order is free.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Outcome
   * - Same line from two ports, or from one port on different channels or
       classes
     - The requests are serialized in the order they reach S4, and which one
       goes first is free. Each line request sees another one whole or not at
       all.
   * - Same ID on one channel
     - Responses return in acceptance order. Requests to one line are
       serialized in acceptance order (section 3.6). Requests to different
       lines may be serialized in any order.
   * - Two stores to one 64-bit word
     - Both are applied in serialization order, and the bytes of both are
       kept. A store that covers only part of a 256-bit beat is a
       read-modify-write, and the line stays busy until it completes.
   * - Read against write
     - The order is free unless the master waits. A read accepted after the
       write's B returns the written data or newer. A write accepted after the
       read's last R transfer does not affect the read. In all other cases
       each line request of the read sees the write's line request whole or
       not at all.
   * - Hit against fill
     - A request to a line whose fill is in flight never reads the data array
       before the fill is written. It merges into the fill or waits. A
       request to the line that the fill evicts misses if it is serialized
       after the miss, and its fill read is issued after the evicted line's
       write-back B, so it returns the written-back data. If it is serialized
       before the miss, it hits the old copy, and the way is not replaced
       until that hit's array access has completed.
   * - Requests against a full-line allocation
     - A write that covers the whole line and allocates is serialized as
       SER_MISS_ALLOC and is complete at that point. A read, partial write or
       full-line write of the line that reaches S4 before the line has been
       written into the data array waits and is serialized after it. A read
       returns the allocation's data, and writes are applied over it in
       order. A request to the evicted line is served as described for the
       evicted line of a fill.
   * - Evicted line against its write-back awaiting B
     - A miss to a line whose write-back has left the slice but has no B yet
       allocates as usual. Its fill read is issued after that B and returns
       the written-back data.
   * - Two writes of one line
     - Writes of one line go to memory in the order in which the slice
       created them, each after the B of the one before, also when a line
       is written back, allocated again by a full-line write and written back
       again while the first write still waits for a write slot or for its B.
       Memory then holds the newest data.
   * - Read of an evicted line with an uncorrectable word
     - A read of the line serialized after the eviction, but before the
       victim's read-out finds the uncorrectable word, answers SLVERR and does
       not allocate the line. So does every later read until a full-line
       write, unless the poison table was full (section 8.3).
   * - Secondary miss merging
     - Requests that meet the MSHR of their line merge in serialization
       order. Reads merged before the first merged write get the fill data.
       Merged writes are applied over the fill data in order and are
       acknowledged when serialized. Reads merged after a merged write get the
       fill data with the earlier merged writes applied. A write that arrives
       after such a read does not merge and waits until the MSHR retires. A
       read waits in the same way when four reads are already merged. A
       request serialized after the last fill beat has been written into the
       MSHR's line buffer does not merge and waits until the MSHR retires or
       frees, which for a fill that allocates is after the line has been
       written into the data array. This holds for a bypass read too, whose
       merged reads may still wait for delivery. An MSHR of a bypass read
       takes further reads only, and one of a no-allocate write takes
       nothing.
   * - Stash against a read miss in flight
     - A stash write to a line with an allocating read miss in flight merges
       into it as a write. Reads merged before the stash get the fill data and
       reads after it get the stash data. The line is not protected when the
       fill was allocated by another partition, and it is protected as by a
       stash hit when the fill was allocated by the stash's own partition. If
       the read miss is a bypass, the stash waits for it to complete and then
       allocates as usual. A read that meets a stash's fill in flight merges
       after the stash, gets the stash data, and decrements the reader count
       when the fill completes if its partition is not the owner. Reads merged
       before the stash do not count.
   * - Maintenance against traffic
     - Maintenance operations are serialized line by line with the requests
       (section 7.2). A clean writes back the data of the last write before
       it, and a later write makes the line dirty again. Requests to a line
       whose write-back has not yet been read out of the data array wait for
       it. An operation that meets a selected line with a fill or a hit in
       progress waits for it. Section 7.3 gives the completion guarantee,
       which holds under any traffic, a stash stream included.
   * - Uncorrectable error on a clean line against younger requests
     - The read or partial store that finds the error is turned into a
       refetch in its own place in the order. Younger requests to the line
       wait behind it and then merge into the refetch, so nothing is
       reordered.
   * - Refetched store against the requests around it
     - The store's B is sent when the store is serialized, before the error
       is found. Its bytes are the first merged write of the refetch's MSHR,
       so a full-line write serialized after the store, which waits for the
       fix-up, merges over them. Reads merged behind the store get the
       memory's data with the store's bytes and the later merged writes. A
       write that arrives after such a read waits until the MSHR retires. If
       the refetch fill fails, the store is handled as a merged write of a
       failed fill.
   * - Write-back against refetch
     - A miss to a line whose write-back is not yet acknowledged issues its
       fill read only after the write-back's B, and returns the written-back
       data.
   * - No-allocate write against an older write-back of the same line
     - The no-allocate write is issued only after the write-back's B, so the
       memory commits the two in serialization order, even if it reorders
       writes of different IDs.
   * - Fill error against merged writes
     - Each read waiting on the fill gets, on each transfer, the memory's
       response for the fill beat it uses. A read merged after writes that
       cover every byte of a beat uses no fill data there, and that transfer
       returns the merged bytes with OKAY. The same holds for a fill answered
       SLVERR for poison (section 8.3). The line is not allocated. The
       bytes of merged writes, already acknowledged, are written to memory
       with their byte enables, so a later read of the line returns them. If
       that write fails too, the bytes are reported as lost data
       (ERR_MERGE_LOST and IRQ_STATUS.LOST_DATA).
   * - Epoch change against requests in flight
     - All line requests of a transaction are served under the settings in
       force when the transaction was accepted, whatever boundaries pass
       while it is in flight. A transaction accepted before the cycle of the
       boundary carries the old settings, one accepted two or more cycles
       after it carries the new settings, and one in between carries either.
       This holds for the stash settings too (STASH_EN, PROT_CAP, the zero
       test of MAX_AGE, way mask). The aging sweep is not a request, and its
       visit of a set compares ages with the MAX_AGE in force at the visit.
   * - Region remap against traffic
     - The remap sequence of section 6.8 holds new transactions at AXI
       acceptance, drains, clean-invalidates the old and the new range of the
       region in every slice, applies the new entry and releases. A
       transaction accepted before the hold completes under the old table,
       and one accepted after the release uses the new table. W beats of a
       write accepted before the hold are still accepted during the hold, so
       the sequence cannot deadlock. No line is held by two slices at once.
       A remap refused for a poisoned line (section 6.8) releases the ports
       with the old table, so a transaction accepted after the release uses
       the old table.
   * - Requests of different latency classes from one port
     - They use separate queues and never block each other. Their order is
       free, also on one line.

5.3 Serialization record
------------------------

Each slice drives a serialization record on an instance of the interface
mnd_ser_if named ``ser`` inside the slice. The top names the slice instances
``u_slice`` in a generate block ``slice_gen``, so the record of slice s is
reached at ``mnd_llc.slice_gen[s].u_slice.ser``. The record (type mnd_ser_t)
is valid for one cycle for each operation that leaves S4 without replay or
park, in serialization order. Its fields are listed below.

===========  ===================================================================
Field        Content
===========  ===================================================================
op           OP_READ, OP_WRITE, OP_PREFETCH, or an injected operation
             (OP_FIXUP, OP_MAINT, OP_SWEEP, OP_SCRUB)
outcome      SER_HIT, SER_MISS_ALLOC, SER_MISS_MERGE, SER_BYPASS, SER_POISONED
             or SER_OTHER. A scrub has SER_HIT when it rewrites its row and
             SER_OTHER when it is a no-op (section 9).
line         Line address. For OP_SWEEP the set visited is in the set bits and
             the other bits are zero.
write        Write request
full         The write covers the whole line
stash        Stash, that is a write with AWUSER[3] set in a partition with
             STASH_EN set
port         Requester port
axi_id       AXI ID of the transaction
tag          Reorder-buffer slot of a read
part         Partition of the request, zero for OP_SWEEP
way          Way hit or allocated, and for SER_MISS_MERGE into an allocating
             fill the way of that fill
sweep_parts  For OP_SWEEP, the partitions whose protected lines the visit
             ages (one bit per partition), else zero
===========  ===================================================================

A testbench matches the records to AXI transactions by (port, AXI ID, line)
in order, applies each write's bytes at its record and takes each read's
expected data at its record.

A refetch fix-up (op OP_FIXUP, outcome SER_OTHER) follows the record of the
hit it refetches and carries that hit's line, port, AXI ID and tag, with
write set for a store. It matches no transaction, and the hit's own record
stays its place in the order.

A fill fix-up, which ends an allocating MSHR, and a scrub carry the fields
below, and their write, full, stash, port, axi_id, tag and sweep_parts are
zero. Neither matches a transaction.

=============  ==========  =================================================
Operation      Outcome     line, way and part
=============  ==========  =================================================
Fill fix-up    SER_OTHER   The MSHR's line and way, and the partition of the
                           request that allocated the MSHR (op OP_FIXUP, fill
                           done or fill error)
Scrub          SER_HIT or  The line, the way it was read from, and the line's
               SER_OTHER   owner (op OP_SCRUB, section 9)
=============  ==========  =================================================

The record does not name the kind of a fix-up. A record with outcome
SER_MISS_ALLOC allocates an MSHR for its line, except a full-line write whose
victim way was invalid or clean, and so does a refetch fix-up. Each such MSHR
ends with exactly one fill fix-up of its line in the same slice. A fix-up of a
line that has such an MSHR open is therefore its fill fix-up, and any other
fix-up is a refetch fix-up.

A prefetch (op OP_PREFETCH, section 6.9) is recorded when it leaves S4,
which every prefetch does, because it never replays or parks. Its outcome is
SER_MISS_ALLOC when it allocates an MSHR and a way, and SER_OTHER when it is
present or dropped. It carries its line, port and partition, the way it
allocated, and zero in write, full, stash, axi_id, tag and sweep_parts. It
matches no transaction and changes no data. A SER_MISS_ALLOC prefetch ends
with one fill fix-up of its line like any allocating miss, and a demand read
serialized after it may merge into its MSHR (SER_MISS_MERGE with its way).

A maintenance visit (op OP_MAINT, outcome SER_OTHER) has the fields below. The
set of a maintenance record is always line[log2(NUM_SETS)-1:0]. Fields not
listed are zero. Section 7.2 defines which lines a visit handles.

=========  ===================================================================
Field      Content of a maintenance record
=========  ===================================================================
write      The visit wrote a dirty line back
line       The line written back, or with write clear the set index (upper
           bits zero)
way        The way written back, or zero
part       MAINT_SEL.PART of a software operation, otherwise not defined
=========  ===================================================================

6 Partitions and configuration
==============================

6.1 Partition lookup
--------------------

Each requester port has a QoS map of 128 entries indexed by
{AxUSER[2:0], AxQOS}, and each entry holds a partition number. The partition
of a transaction is QOS_MAP[port][{AxUSER[2:0], AxQOS}], read when the
transaction is accepted. The transaction is then stamped with that partition's
active settings, CTRL.PART_EN and the admission generation, and all its line
requests carry the stamp. The QoS maps are not shadowed. A
transaction accepted two or more cycles after the access phase of a map write
uses the new entry, so software changes a port's map only while the port is
idle or when either mapping is acceptable. CTRL.PART_EN is not shadowed
either and follows the same rule. A transaction accepted before the access
phase of a CTRL write carries the old PART_EN, one accepted two or more cycles
after it carries the new value, and one in between carries either.

6.2 Settings, epochs and commit
-------------------------------

Each partition has shadow and active settings: way mask, read-allocate and
write-allocate flags, stash enable, protection cap, maximum stash age and
latency class. New transactions are stamped with the active settings.
Software writes the shadow registers and then sets the partition's bit in
COMMIT. At the partition's next epoch boundary the active settings take the
shadow values if the bit is set, the bit clears, and EPOCH increments. An
epoch boundary of partition p is a write of EPOCH_ADVANCE with bit p set, or
the expiry of p's epoch timer. A boundary occurs in one cycle, the access
phase of the EPOCH_ADVANCE write or the cycle of the expiry, and a write and
an expiry in the same cycle make one boundary. A COMMIT write whose access
phase is in the cycle of a boundary of p leaves the bit set for p's next
boundary, and a shadow write in that cycle is not applied at that boundary.

Partition p counts the cycles since its last boundary, or since reset, in
which EPOCH_TIMER is not zero. With EPOCH_TIMER = N > 0, the timer expires in
each cycle in which this count, including that cycle, reaches N or more, so p
has a boundary every N cycles. With EPOCH_TIMER = 0 the timer is off and the
count holds. Writing EPOCH_TIMER does not restart the count. After reset, or
after a boundary made while the timer was off, the first expiry therefore
comes N cycles after the access phase of the write that sets the timer from
0, and a new N at or below the count gives an expiry in the cycle after the
access phase.

PROT_CAP values above 8 act as 8. A CLASS value of 3 is stored as 2 (bulk).
With an active way mask of zero, all misses of the partition are bypasses.

6.3 Admission generation
------------------------

A commit that changes an active setting, a change of CTRL.PART_EN and a region
remap each start a new admission generation. STATUS.GEN toggles when the change
is made, provided no transaction admitted two generations back is still
outstanding. Otherwise the toggle waits until those transactions have
completed, so at most two generations are outstanding and two quick changes
never mix them. STATUS.DRAIN_BUSY is high while any port
has outstanding transactions admitted under a generation other than the
current one, or any prefetch stamped under such a generation has not yet
left S5 (section 6.9). Work that must follow a change (the reclaim walk of section 6.4,
the clean step of a remap) starts only after GEN has toggled and DRAIN_BUSY is
low, which means all transactions admitted under the old settings have
completed.

6.4 Way masks and isolation
---------------------------

A miss allocates only in ways of its partition's stamped way mask. With
PART_EN set in its stamp, a way is a candidate only if it is also invalid or
holds a line owned by the requesting partition. Any partition hits in any way. Each
line records its owner partition at allocation, also while PART_EN is clear.

No request stamped with PART_EN set evicts a line owned by another partition.
This holds through mask changes. When a commit removes ways from a partition's
active mask, or PART_EN changes from 0 to 1, the block runs a reclaim walk
once GEN has toggled and DRAIN_BUSY is low. The walk visits every set of every
slice like a maintenance operation (section 7) and clean-invalidates each
valid line that lies in a way outside the active mask of its owner, as read at
the visit. A protected line is reclaimed too, and its protection ends. Such a
line stays readable until the walk reaches it, and its way becomes usable by
the partitions that now own it once it is invalid. MAINT_BUSY is high during
the walk, and the walk does not set IRQ_STATUS.MAINT_DONE. A further change
that calls for a reclaim walk while one runs starts another once the first has
completed. A reclaim walk that falls due while a software operation or the
clean step of a remap runs waits until that has completed, and is never
dropped. If a START write of MAINT_CTRL has its access phase in the cycle in
which a reclaim walk would start, the software operation goes first and the
reclaim walk follows it. Maintenance operations and the reclaim walk are not
requests and are not evictions in the sense of this rule.

6.5 Allocation policies
-----------------------

A read that misses allocates when its partition has READ_ALLOC set, and a
write that misses allocates when it has WRITE_ALLOC set. With neither flag the
partition is no-allocate. Hits are served from the cache under all policies,
and a write hit makes the line dirty.

An allocating read miss, or a partial write miss, fetches the line from memory
(a fill). A write that covers the whole line allocates without a fill and is
complete when it is serialized. Requests to its line that follow wait until
the line has been written into the data array. A miss
that does not allocate is a bypass. A bypass read returns the memory's data
without allocating. A bypass write is acknowledged when serialized and is
written to memory with its byte enables. A miss that should allocate becomes a
bypass when it has no candidate way, which happens when each way of the mask
is protected, has a fill pending, has an array access in progress, or (with
PART_EN set) belongs to another partition.

Replacement is 2-bit RRIP within the candidate ways. Replacement state is not
visible at the ports, and no test may depend on which way is chosen.

6.6 Latency classes
-------------------

The CLASS field of a partition selects critical (0), real-time (1) or bulk
(2). Each slice serves its input queues by strict priority, critical first,
with one exception. A request that has waited in its slice for the aging
threshold and can proceed goes ahead of all classes, oldest first. The
threshold is set so that no request waits more than 64 cycles in a slice's
input queues before it is issued into the lookup pipeline, as long as the
response queues of its port have space (section 12.4).

6.7 Stash and protection
------------------------

A write with AWUSER[3] set, in a partition with STASH_EN set, is a stash. A
stash allocates in the slice that the region table gives for its line (the
ISP's stash region is normally pinned to the NPU's slice), within its
partition's way mask, even when WRITE_ALLOC is clear. A full-line stash
allocates without a fill, and a partial one merges with a fill. With
STASH_EN clear the hint is ignored and the write follows the partition's
policy. A stash is served under the settings of its stamp (section 6.2), so
a commit never changes a stash already accepted.

A stash protects its line with the reader count of AWUSER[5:4] and age 0
when the count is 1 to 3, the stamped MAX_AGE is not 0 and the partition's
cap has room. Otherwise the line is unprotected. The same rule applies when
the stash meets a line of its own partition, whether it hits or merges into
a fill that its partition allocated: the line takes the new count and age 0,
or becomes unprotected with a count of 0. A line that is already protected
keeps its place under the cap. A stash that hits a line of another partition
is an ordinary write hit, and one that merges into a fill allocated by
another partition leaves the line unprotected.

Each read from a partition other than the owner that is serialized after the
stash decrements the count. A read hit counts when it is serialized, except
a read of a poisoned line, which answers SLVERR (section 8.3). A full-line
stash takes its count when it is serialized, and the reads that follow it
wait until its line is written and then count as hits. Reads merged into a
partial stash's fill count when the fill completes, at the fill-done fix-up
(OP_FIXUP record of the line's slice). Reads merged before the stash, and
reads of the owner partition, do not count. Protection ends when the count
reaches 0.

A protected line is never chosen as a victim. Each partition may hold at
most PROT_CAP protected lines in a set (section 6.2), and lines whose fill is
still pending count. A stash that would exceed the cap
leaves its line unprotected, and PROT_OVERFLOW counts it. This applies to a
stash allocation and to a stash by the owner on an unprotected line. A stash
or miss that finds no candidate way (section 6.5), for example because every
way of the mask is protected, is served without allocating. It is recorded
as SER_BYPASS and counted in BYPASS.

The age of a protected line counts the epoch boundaries of its owner
partition. Each slice applies the boundaries through passes of its aging
sweep, which run as follows:

1. The slice counts, per partition, the boundaries that wait for a pass, up
   to 15. Further boundaries of a partition with 15 waiting are dropped,
   which cannot shorten a protection because ages saturate at 15.
2. When no pass runs and a boundary waits, a pass starts and takes one
   waiting boundary of every partition that has one.
3. The pass visits each set once, from set 0 upwards, with one injected
   operation per set at the lowest priority (subject to the scheduler's
   aging). Each visit is recorded as OP_SWEEP with its set and partitions.
4. A visit adds 1 to the age of each protected line of those partitions,
   saturating at 15, and ends the protection when the age reaches the
   owner's MAX_AGE in force at the visit.

A boundary that arrives during a pass waits for the next pass, so the sets
that the running pass has not visited yet are aged twice, once by each
pass. The age of a line can therefore lag its partition's boundaries by the
passes ahead, and a line stashed after a boundary but before the pass
reaches its set is aged by that pass. A MAX_AGE of 1 ends a protection at
the first visit after the stash, and a MAX_AGE of 0 leaves stashes
unprotected.

6.8 Region table and remap
--------------------------

The region table has 16 entries, each with a START and a LIMIT page
(addr[39:12], both inclusive), an enable, a pinned flag and a slice. Software
writes the shadow entry and then writes REMAP_CTRL with the region index and
START. The remap runs as follows, with STATUS.REMAP_BUSY and REMAP_CTRL.BUSY
high throughout:

1. Hold. All ports stop accepting AR and AW. Transactions already accepted
   continue, and the W beats of accepted writes are still accepted.
2. Drain. A new admission generation starts, and the sequence waits until
   all transactions accepted before the hold have completed.
3. Clean. All slices clean-invalidate each line of the old range (the
   active entry, if enabled) and of the new range (the shadow entry, if
   enabled), and the sequence waits for the B of each resulting write-back. Both
   ranges are cleaned because a remap moves lines of either range between
   slices. Every slice walks both ranges, so lines that were hashed because
   no region covered them, and lines held in a slice other than the one the
   new entry gives, are cleaned as well.
4. Apply. The active entry takes the shadow values, unless a poison table
   holds a line of either range, in which case the remap is refused and the
   active entry is left as it was.
5. Release. The ports accept transactions again.

A START written while a remap runs is ignored. If a maintenance operation or a
reclaim walk is running, or a software operation starts in the cycle in which
the clean step would start, the clean step starts after it completes. The
clean step runs as two range walks of section 7, the old range first, each
with the pages of its entry as the range (START * 4096 to
LIMIT * 4096 + 4095). It keeps STATUS.MAINT_BUSY high and does not set
IRQ_STATUS.MAINT_DONE. Shadow entries have no effect outside this sequence.

The clean step and the apply step use the shadow entry as it stands when the
clean step starts, so the entry applied is always the one whose range was
cleaned. A write to the entry while REMAP_BUSY is high takes effect in this
remap only if it comes before the clean step starts, and otherwise waits for
the next remap of the region. Software therefore writes the shadow entry
before the START write and leaves it alone until REMAP_BUSY is low.

A poison entry belongs to the slice that made it (section 8.3), so a remap
that moved a poisoned line to another slice would let that slice serve the
line from memory with OKAY. The apply step therefore compares the line of
every valid entry of every slice's poison table with the old range (if the
active entry is enabled) and the new range (if the copied shadow entry is
enabled). The comparison uses the tables as they stand in the cycle in which
the clean step completes. Every write-back of the clean step has had its B by
then, and its entry is made when the write is issued, so a line poisoned by
the clean step itself is found as well, unless its slice's table was full
and the line took no entry (POISON_FULL, which software treats as fatal,
section 8.3). No new transaction is accepted from the hold step to the
release. Transactions accepted before the hold are served during the drain
step, so no entry of either range can be made or cleared between the
comparison and the apply.

The check is deliberately broad. A poisoned line anywhere in either range
refuses the remap, even where the new table would leave that line in the
slice that holds its entry (for example a region shrunk or grown over the
line, or a region whose pages are hidden by a lower-numbered region). The
refusal comes at the apply step, after the hold, the drain and the clean
step have run, so software checks the poison table registers before a START
to avoid a remap that will be refused.

If any entry matches, the remap is refused. The clean step has still run to
completion, the active entry keeps its old values, REMAP_CTRL.REFUSED is set
and the ports are released as for an applied remap. The poisoned line stays
in its slice's table under the old mapping, so its reads answer SLVERR as
before. Software finds the poisoned lines in the poison table registers
(section 11.7), clears each by a write of the whole line (section 8.3) and
starts the remap again. That whole-line write answers OKAY and makes the
line valid with its new data, and any read of the line serialized before it
still answers SLVERR. REFUSED is cleared in the cycle after the START write,
so a read of REMAP_CTRL in that cycle or later returns REFUSED 0 while the
remap runs. It is set in the cycle in which REMAP_BUSY falls, together with
the release, so a read that finds BUSY low finds REFUSED valid.

6.9 Prefetching
---------------

Each requester port watches its own demand reads for unit-stride streams and
prefetches the lines ahead of them into the cache. A prefetch is a read
lookup that allocates a line and returns nothing. Prefetching changes timing
only: every read returns the data it would return without it, every ordering
rule of section 5 holds, and no prefetch stamped with PART_EN set evicts a
line of another partition. A prefetch never waits for a resource that a
demand request needs. It is dropped instead.

A partition's prefetcher is set by its PREFETCH register (section 11.3),
which is shadowed and committed at the partition's epoch boundary like the
other settings. DISTANCE is the number of lines a stream is prefetched ahead
of the newest demand read, from 1 to 32. PREFETCH.DISTANCE keeps the value
written, and the commit stores it clamped to that range, so a written 0 acts
as 1 and a value above 32 as 32. A commit changes the active settings when a
value in force differs (section 11.3). Each bit of
PF_DISABLE (section 11.2) refuses prefetches into its region. It is not
shadowed, because it moves no line. It is seen by prefetches that reach the
router's crossbar two or more cycles after the access phase of its write,
and a prefetch that passed the router earlier can still allocate a line of
the region up to 80 cycles after that access phase. Software therefore sets
the bit of a stash region before the region's stash traffic starts, so that
no prefetch fills a line ahead of its stash into the reader's ways. Reset
clears every ENABLE and every PF_DISABLE bit.

A port's stream table has four entries for each partition, so one
partition's reads never train, allocate or replace another partition's
entries. A read line request trains its partition's entries when it is
stamped with READ_ALLOC and the partition's active ENABLE is set. Writes never
train. A stream is a sequence of line requests whose lines step by one or two
lines in one direction, up or down, and it is confirmed on its second step.
A line of the stream that the port has already prefetched also counts as a
step, so a stream read in bursts with gaps stays one stream. From the
confirming step on, each demand line of the stream issues prefetches of the
lines up to DISTANCE lines beyond it, each line once, within the demand
line's 4 KiB page. A stream continues into the adjacent page only after a
demand read of the stream reaches that page. A port stamps at most 24
prefetches of one partition in any 88 cycles, and further lines of its
streams wait. With the 4 that the port's queue can hold, at most 28
prefetches of one partition are issued at one port in any 88 cycles. A prefetch is stamped when the port issues it, with its partition's
active settings, CTRL.PART_EN and the current generation, and it is served
under that stamp. A prefetch whose line the demand stream has overtaken is
not offered to the router later than four cycles after the read line request
that overtook it was split from its burst. One offered before then stays
offered until the router takes it, and it is then present or merged into. While a port is held for a remap, and at an epoch
boundary of a partition whose active settings change, the port forgets the
streams concerned and the prefetches it has not yet offered to the router.
A prefetch already offered is issued when the router takes it.

A prefetch is issued when the router accepts it. Every issued prefetch
then ends exactly once, in one of the outcomes below, in this order of
precedence.

==================  ==========================================================
Outcome             Condition
==================  ==========================================================
Dropped (region)    Its line lies in a region whose PF_DISABLE bit is set
Dropped (wait)      It has waited 64 cycles in the router, or 64 cycles in its
                    slice, without going on. The wait counts from the cycle
                    after it arrived, and a prefetch that goes on in the
                    cycle its wait reaches 64 is not dropped
Present             It hits, or its line has a miss or an array access in
                    progress, or a request of the line waits for replay or is
                    parked
Dropped             Its line is poisoned, its stamp has no READ_ALLOC, no way
                    is a candidate under section 6.4 and 6.5, fewer than 8 of
                    the slice's MSHRs are free, a request waits for an MSHR,
                    8 of the slice's MSHRs hold prefetches, or 4 hold
                    prefetches of its partition
Filled              Otherwise. It allocates a way and an MSHR as a read miss
                    of its partition that allocates, and fetches the line
==================  ==========================================================

A prefetch that is present or dropped changes no state of the line. A row in
which the prefetch's lookup corrected or found an error is written back as
section 9 states for every lookup. A filled prefetch evicts a victim under
the rules of sections 6.4 and 6.5, writes a dirty victim back, and inserts
its line at the lowest replacement priority until a demand request uses it.
Which way a later miss replaces stays unobservable (section 6.5). A fill
error leaves the line unallocated. The MSHR limits above are those of the
shipped builds, which all have 32 MSHRs. The proof builds scale them (a
quarter of the MSHRs and at least 2 free, a quarter held by prefetches, an
eighth per partition, at least 1 each).

A prefetch is useful when a demand read hits the line it filled before any
other demand request has used the line, or is the first demand read to merge
into its MSHR before the fill completes. Each prefetch is useful at most once.
A demand write that meets the line or merges first makes it used without
counting. The five prefetch counters of section 11.8 count per partition, as
stamped: ISSUED, PRESENT, FILLED, DROPPED (every drop of the table above) and
USEFUL, which is counted for the partition that issued the prefetch. Once the
block is idle, ISSUED equals PRESENT plus FILLED plus DROPPED for every
partition, provided that no counter was cleared or saturated since all five
were last zero together.

The outcome of each issued prefetch can be observed at the points below.
Slice s reports a prefetch outcome of S5 and a drop in its FIFO, each as an
mnd_pf_evt_t with kind, drop reason and partition, valid for one cycle, and
both can occur in the same cycle. The router reports the issue and the
region or wait drop of each port's prefetch in the same form.

=====================================  =======================================
Signal                                 Events
=====================================  =======================================
``mnd_llc.slice_evt[s].pf``            PRESENT, FILLED, DROPPED with its reason,
                                       USEFUL_HIT, USEFUL_MERGE
``mnd_llc.slice_evt[s].pf_timeout``    DROPPED (wait in the slice)
``mnd_llc.router_pf_issue[p]``         ISSUED by port p
``mnd_llc.router_pf_drop[p]``          DROPPED (region, or wait in the router)
=====================================  =======================================

A prefetch counts for STATUS.DRAIN_BUSY and the generation toggle (section 6.3)
from the cycle after it is stamped until it has left S5. Each unit's view of
its prefetches reaches the register file one cycle later, so
STATUS.DRAIN_BUSY can stay high for up to three cycles after the last
prefetch of an old generation has left S5, and the register file does not
rely on that view in the cycle of a toggle and the cycle after it (section
11.2). A prefetch
leaves S5 within 400 cycles of its stamp, because every wait on its way is
bounded. A prefetch that allocated an MSHR is then a fill in flight, which
maintenance walks, the reclaim walk and the clean step of a remap wait for as
for any miss, and a line that a walk has cleaned or invalidated can come back
by a prefetch as by any read.

7 Maintenance operations
========================

Software selects an operation in MAINT_CTRL (OP and KIND), its operands in
MAINT_BASE, MAINT_LIMIT and MAINT_SEL, and starts it by writing MAINT_CTRL
with START set. The operands are read when START is written. MAINT_CTRL.BUSY
and STATUS.MAINT_BUSY are high from the cycle after the START write until the
operation completes, and IRQ_STATUS.MAINT_DONE is set when it completes. A
START written while MAINT_BUSY is high starts nothing and is not remembered. A
START write must write byte 0 as well as byte 3 (PSTRB[0] and PSTRB[3]), and
one that does not starts nothing. MAINT_BUSY is also high during the reclaim
walk (section 6.4) and the clean step of a remap (section 6.8), which use the
same walks. MAINT_CTRL.BUSY and STATUS.MAINT_BUSY are the same bit, so both
read 1 during those walks too. Between an operation and a reclaim walk or
clean step that waited for it, MAINT_BUSY can read 0 for one cycle. One
operation runs at a time.

7.1 Operations and selections
-----------------------------

The operations are listed below.

=====  ==========  ===========================================================
OP     Name        Action on each selected line
=====  ==========  ===========================================================
0      CLEAN       A dirty line is written to memory and stays valid and clean
1      INVALIDATE  The line is invalidated, and dirty data is discarded
2      CLEAN_INV   A dirty line is written to memory, then the line is
                   invalidated
=====  ==========  ===========================================================

OP value 3 acts as CLEAN_INV. The selections are listed below. KIND value 3 is
reserved, and a START with KIND 3 starts nothing.

=====  =========  ============================================================
KIND   Name       Selected lines
=====  =========  ============================================================
0      RANGE      Lines with MAINT_BASE <= line address <= MAINT_LIMIT, in
                  every slice. Address bits [5:0] of both are ignored. A
                  limit below the base selects nothing.
1      PART       Lines owned by partition MAINT_SEL.PART, in every slice
2      SET_WAY    The line in MAINT_SEL.SLICE, MAINT_SEL.SET and
                  MAINT_SEL.WAY. A slice or set beyond the build selects
                  nothing.
=====  =========  ============================================================

A line is selected only while it is valid. The operations treat special lines
as follows.

- An invalidate of a dirty line discards its data, and memory keeps the data
  it held before. No write is issued.
- Invalidate and clean-invalidate drop a protected stash line like any other,
  and its protection ends. A clean leaves the protection of a line as it is.
- The poison table is not changed by maintenance. A line in the table is in
  the array only when a CLEAN wrote it back and left it valid and clean. An
  operation handles such a line like any other clean line, and its reads
  return SLVERR until a full-line write in either case. A dirty line with an
  uncorrectable data word that an invalidate drops is discarded without a
  poison entry, and one that a clean writes back is entered in the table as
  for a victim (section 8.3).

7.2 Walks
---------

Each operation runs as a walk in every slice concerned, all slices at once.
A walk injects one maintenance operation (a visit) per set into the slice's
scheduler. The visit is serialized in S4 like a request and updates the set's
tag and state rows in S5, so maintenance is ordered line by line with the
requests and needs no traffic hold. The sets visited are listed below.

==========  ==================================================================
Selection   Sets visited in each slice
==========  ==================================================================
RANGE       With L = MAINT_LIMIT - MAINT_BASE + 1 lines, the L sets from the
            set of MAINT_BASE upwards, wrapping at the top, when L is below
            NUM_SETS, and all sets otherwise. None when the limit is below
            the base.
PART        All sets
SET_WAY     MAINT_SEL.SET, in MAINT_SEL.SLICE only
Reclaim     All sets
==========  ==================================================================

A visit handles every selected line of its set. It drops the lines that need
no write-back at once, and writes back at most one dirty line, the one in the
lowest way. When further selected lines of the set are dirty, the set is
visited again, and the next visit looks only at the ways above the one
written back, so a line written again after its write-back is not taken a
second time. A set with k selected dirty lines under CLEAN or CLEAN_INV
therefore takes k visits, and INVALIDATE takes one visit per set. A walk costs
one lookup slot per visited set plus one per further dirty line.

A visit waits while a selected line has its fill pending, until the fill's
MSHR retires, and while a line it would change has a hit in progress in the
data array. A visit that needs a write-back and finds no free MSHR waits for
one like a request. A written-back line stays valid (CLEAN) or is invalid
(CLEAN_INV) from the visit on, and requests to it wait until its data has
been read out of the data array, which keeps later writes out of the
write-back.

Visits have the lowest priority in the scheduler, below the bulk class, and
age like requests (section 6.6), so a walk progresses under full load. At most
four visits of one slice wait in the scheduler at once. Each visit that leaves
S4 gives a serialization record (section 5.3). A walk takes at least one cycle
per visited set, and about two cycles per set without traffic.

7.3 Completion
--------------

A walk ends when every visit has left S5 and every memory write that the slice
held at that point, waiting to be sent or waiting for its B, has received its
B. A write that a miss in progress at that point sends later, the merged bytes
of a failed fill or a no-allocate write, is waited for in the same way. This
covers the walk's own write-backs and every memory write of a selected line
queued before the walk, including writes of lines that are no longer in the
array. Writes created after that point are not waited for, so a walk ends
under any traffic, a stash stream into the slice included. A walk therefore
ends within 3 * T_mem cycles (section 12.7) of the cycle in which its last
visit leaves S5, because a held write waits at most T_mem for a slot and T_mem
for its B, and a write that a busy MSHR hands over later is created within
T_mem. The operation completes when the walks of all slices concerned have ended. The clean step of
a remap is such a walk, so the new mapping goes live only after every
write-back of the clean step has its B, and a read through the new mapping
returns the written-back data. An operation that selects nothing (a RANGE with
its limit below its base, or a SET_WAY with a slice or set beyond the build)
completes in the same way and sets IRQ_STATUS.MAINT_DONE.

When MAINT_BUSY falls, the following holds for each selected line. After
CLEAN or CLEAN_INV, all writes to the line that were serialized before the
visit that handled it, and so all writes whose B was returned before the
START write, are in memory and acknowledged. After INVALIDATE or CLEAN_INV,
the line was invalid at that visit, and it is valid only if a request or a
prefetch serialized after the visit brought it back.

8 Counters, error log, poison table and interrupt
=================================================

The counters, the error log and IRQ_STATUS take their events from the slices
and the memory ports. A slice reports the counts of a line request in the
cycle of its serialization record, and reports its errors on its event
interface (mnd_evt_if), reached at ``mnd_llc.slice_evt[s]`` for slice s, where
field ``err`` holds the record for the log and ``err_sum`` all errors of the
cycle. Memory port p reports its MEM_RESP errors at ``mnd_llc.mem_err[p]``
(mnd_mem_err_t), where ``valid`` marks an error, ``several`` marks a dropped
B and an R error in the same cycle, and ``slice`` holds ID bits [8:6] of the
R beat, or of the B when no R error occurred in the cycle.
An event reported in cycle t is seen by a read of a counter, the error log or
IRQ_STATUS whose setup phase is in cycle t + 2 or later, and not by one whose
setup phase is earlier. IRQ_STATUS drives irq without a further register, so
irq rises in cycle t + 2 when the event's bit is enabled.

8.1 Counters
------------

Each partition has six 32-bit counters. They saturate at 0xFFFFFFFF, and a
secure write of any value to a counter clears it, whatever its PSTRB. A clear
and an increment in the same cycle leave the counter zero. A read of a counter
that is counting returns the value held in the setup phase of the read
(section 11.1), and counting goes on unchanged. Each serialized read or write
line request counts once, for the partition it was stamped with, in HIT, MISS
or BYPASS. The counters are listed below.

==============  ==============================================================
Counter         Counts
==============  ==============================================================
HIT             Line requests that hit
MISS            Line requests that miss and allocate, merge into an
                allocating MSHR, or meet a poisoned line
BYPASS          Line requests served without allocating (no-allocate policy,
                no candidate way, or a merge into a bypass MSHR)
PROT_OVERFLOW   Stashes that left their line unprotected because of the cap
ERR_CORR        Corrected errors (kinds DATA_CORR, TAG_CORR)
ERR_UNCORR      Uncorrectable errors (kinds DATA_UNCORR_CLEAN,
                DATA_UNCORR_DIRTY, TAG_UNCORR)
==============  ==============================================================

Error counts go to the partition recorded with the error. For a data error
this is the owner of the line concerned, also when it is found on a victim or
in the victim buffer. For an error in an MSHR line buffer it is the partition
of the request that allocated the MSHR. A tag or state error is recorded for the partition of the
operation that found it, since the owner field is part of the damaged entry.
Every error event is counted, including several events of one slice in one
cycle, so ERR_CORR and ERR_UNCORR equal the number of events of their kinds
until they saturate.

8.2 Error log
-------------

The error log holds the first error reported after it was last cleared. If
several slices report in one cycle, the lowest slice index is held. A slice's
error is held ahead of a memory port's, and of several memory ports the
lowest index is held. Which of several errors of one slice in one cycle is
held is not specified. Any further error sets OVERFLOW, including the others
of the cycle in which the held error arrived. Writing 1 to ERRLOG_STATUS.VALID clears VALID and OVERFLOW, after
which the next error is held. An error reaches the log in cycle t + 1 when it
is reported in cycle t. An error that reaches the log in the access phase of
the clear is held after it, with OVERFLOW set if others arrived with it, and
errors that reached the log earlier are cleared. A clear changes VALID and
OVERFLOW only, so KIND, SLICE, PART, WAY, SET and ERRLOG_ADDR keep the last
error held. The error kinds are listed below.

=====  ===================  ==================================================
Kind   Name                 Event
=====  ===================  ==================================================
1      DATA_CORR            Single-bit error in a data word, corrected
2      TAG_CORR             Single-bit error in a tag or state entry, corrected
3      DATA_UNCORR_CLEAN    Double-bit data error in a clean line
4      DATA_UNCORR_DIRTY    Double-bit data error in a dirty line
5      TAG_UNCORR           Double-bit error in a tag or state entry
6      POISON_ENTER         Line entered in a poison table
7      POISON_FULL          Poisoned line not recorded, table full
8      FILL_RESP            Memory SLVERR or DECERR on a fill read
9      WB_RESP              Memory SLVERR or DECERR on a write-back or
                            no-allocate write
10     MERGE_LOST           Memory error on a fill-error write
11     MEM_RESP             Memory response dropped, or RLAST that differs
                            from the beat count (section 4.4)
=====  ===================  ==================================================

For kinds 1 to 10, SLICE is the slice that reported the error, and PART is
the partition recorded with it (section 8.1). The other fields depend on
where the error was found, as listed below.

==================  ==========================================================
Found in            ADDR, SET and WAY
==================  ==========================================================
Data array          Kinds 1, 3 and 4. The line, with the set and way it was
                    read from.
Victim buffer       Kinds 1 and 4. The same as for the data array.
MSHR line buffer    Kinds 1, 3 and 4, and kind 8 for its fill read. The MSHR's
                    line, set and way. WAY is not defined for an MSHR that
                    does not allocate.
Tag or state row    Kinds 2 and 5. The line and set of the operation that read
                    the row, and the lowest way with an error. ADDR is not
                    the line of the damaged entry.
Write to memory     Kinds 6, 7, 9 and 10. For a write-back, the line with the
                    set and way it left. For a no-allocate or fill-error
                    write, the MSHR's line and set, and WAY is not defined.
Memory port         Kind 11. SLICE holds ID bits [8:6] of the response, which
                    can name a slice that the build does not have. PART,
                    ADDR, SET and WAY are not defined.
==================  ==========================================================

Kind 11 is not counted in the partition counters.

8.3 Poison table
----------------

Each slice has a poison table of four line addresses. A dirty line whose data
is uncorrectable when it leaves the data array (as a victim or through a clean
operation), or when its row is read out of the victim buffer, is written to
memory as read. Its address is entered in the table as that write is issued,
and DATA_UNCORR_DIRTY and POISON_ENTER are reported in the same cycle. A line
already in the table takes no second entry. A new entry takes the free entry
with the lowest index (section 11.7), and an entry that is cleared reads with
VALID and ADDR zero.

While a line is in the table, all reads of it return SLVERR. A read that finds
the line in the table at its serialization point has the outcome SER_POISONED
and counts as MISS. If the line is cached (a cleaned line), the hit answers
SLVERR. Otherwise the read is served as a miss whose fill answers SLVERR, so
the line is never allocated from memory while it is poisoned. The fill read of a
line always waits for the write-back of that line, and it answers SLVERR when
the newest earlier write of its line was poisoned or the line is in the table
when the fill returns. A read serialized after the eviction but before the
entry, even before the victim has been read out, therefore also returns
SLVERR, and so does such a read when the table is full. A fill answered
SLVERR for poison is not a memory error and reports no FILL_RESP.

A write that covers the whole line clears the entry in its serialization
cycle, whether it hits, allocates, merges or bypasses, and reads serialized
after it return its data, including a read serialized in the next cycle. If such a write is serialized while the poisoned
write-back of its line is still waiting, no entry is made for that write-back,
and reads serialized before the whole-line write still answer SLVERR.
Partial writes are performed and leave the entry. Only reads take the
outcome SER_POISONED, and a partial write of a line in the table is recorded
and counted as it would be without the entry. When the line is not cached,
such a write is SER_MISS_ALLOC (counted in MISS) in a partition that allocates
writes, and it is served as a miss whose fill answers SLVERR, so its bytes are
written to memory with their byte enables as for a failed fill (section 9)
and the line is not allocated. It is SER_MISS_MERGE when it merges into an
MSHR of the line, and SER_BYPASS (counted in BYPASS) in a partition that does
not allocate writes, where it is written to memory with its byte enables.

The table belongs to its slice and is not changed by a region remap. A
remap whose old or new range holds a line of any poison table is refused
(section 6.8), so a line in a table is always served by the slice that holds
its entry, and a full-line write of it always reaches that entry.

When the table is full, the line is written back without an entry,
ERR_POISON_FULL is logged and IRQ_STATUS.POISON_FULL is set. The next
poisoned line of that slice is treated the same way until an entry is
cleared. STATUS.POISON_FULL is high while the table of any slice is full.
Software treats it as fatal, since a later read of an unrecorded line can
return the bad data with OKAY.

8.4 Interrupt
-------------

irq is high while any IRQ_STATUS bit is set together with its IRQ_ENABLE bit.
IRQ_STATUS bits are set by the events below and cleared by writing 1. Every
error event sets its bit, also one that the error log does not hold because
VALID was already set. When a write of 1 to a bit has its access phase in the
cycle in which an event sets that bit (cycle t + 1 for an event reported in
cycle t), the bit stays set.

=============  ===============================================================
Bit            Set by
=============  ===============================================================
ERR_UNCORR     Error kinds DATA_UNCORR_DIRTY, TAG_UNCORR and POISON_ENTER
LOST_DATA      Error kinds WB_RESP and MERGE_LOST
POISON_FULL    Error kind POISON_FULL, and each cycle in which a poison
               table is full
MAINT_DONE     Completion of an operation started through MAINT_CTRL
MEM_RESP       Error kind MEM_RESP
=============  ===============================================================

POISON_FULL is set again in each cycle in which a poison table is full, so a
write of 1 clears it only once no table is full. MAINT_DONE is set from the
cycle after the first cycle in which MAINT_BUSY is low at the end of the
operation.

9 Errors
========

Tag and state entries carry SECDED per entry, and data carries SECDED per
64-bit word. The table below gives the handling of each error. All error
events are logged (section 8.2). Corrected and uncorrectable data and tag
errors are counted (section 8.1).

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Event
     - Action
     - Interrupt
   * - Single-bit error in a tag or state entry
     - Corrected in use. The next operation of the set that leaves S4 without
       replay or park writes the corrected rows back in S5.
     - None
   * - Single-bit error in a data word
     - Corrected in use. A read hit that corrects a word injects a scrub
       operation, which is serialized with the requests to its line. If the
       line is still in the way it was read from and no hit of it is in
       flight, the scrub reads, corrects and rewrites both beats, and its
       serialization record has outcome SER_HIT. Otherwise it is a no-op with
       outcome SER_OTHER, and a write that reached the line first is kept. A
       scrub reports no error of its own and leaves uncorrectable words as
       they are. Up to four scrubs wait per slice, and a further one is
       dropped until the next read of its row.
     - None
   * - Double-bit error in a data word of a clean line, read hit
     - The line is invalidated and the read is refetched in its own place
       (its record has outcome SER_HIT and it counts as HIT, because the error
       is found after serialization). The read completes with OKAY and the
       memory's data. Its in-flight
       entry holds the line until a refetch fix-up has passed S5, which
       gives the way to an MSHR with the fill pending, so every later request
       of the line merges into the refetch or waits for it. The fix-up waits
       in the replay queue while no MSHR is free. DATA_UNCORR_CLEAN is
       reported. The line filled by the refetch keeps the owner partition
       it had, so a repair never moves a line between partitions, and it is
       neither stashed nor protected. An error only in a beat that the read does not
       request is reported and the read is answered OKAY. A line cleaned
       with the error is written to memory as read and poisoned, but its
       poison entry is made only when that write-back is issued. A read that
       finds the error before then is refetched as above, and the refetch
       waits for the write-back and takes its poison flag, so the read
       answers SLVERR and the line is not allocated (section 8.3). The read
       reports DATA_UNCORR_CLEAN, and the write-back DATA_UNCORR_DIRTY and
       POISON_ENTER.
     - None
   * - Double-bit error in a data word of a clean line, partial store hit
     - The line is invalidated and the store becomes an allocating miss that
       merges with a refetch. The store keeps its place in the order (its
       record has outcome SER_HIT and it counts as HIT), and its B is OKAY. A
       refetch fix-up, as for a read hit, gives the way to an MSHR with the
       fill pending and the store's bytes merged, so the way is filled with the
       memory's data under those bytes and is dirty. Later reads return that
       data with OKAY, and nothing is poisoned. A partial store to a clean line
       reads every beat that it does not write whole, including a beat it does
       not touch, and an uncorrectable word in any of them turns the store into
       this refetch, also when the store covers the word. A single-bit error
       found in a beat that the store does not touch is not reported and is
       left to the next read, which corrects it and asks for a scrub. A
       store refetch drops the store's stash hint, so its line is neither
       stashed nor protected either.
       DATA_UNCORR_CLEAN is reported once, by the store that finds the word.
     - None
   * - Double-bit error in a data word of a dirty line, read hit
     - The read returns SLVERR for that line request. The line stays valid
       and dirty, so every later read of it returns SLVERR and reports again.
       A later write that covers the whole word rewrites it with fresh check
       bits, a whole-line write replaces the line, and an eviction or clean
       poisons it (section 8.3).
     - ERR_UNCORR
   * - Double-bit error in a data word of a dirty line, partial store hit
     - The store's bytes are merged and the word is written back with its
       check bits kept uncorrectable, so later reads return SLVERR. B is
       OKAY.
     - ERR_UNCORR
   * - Uncorrectable dirty data leaving the data array (victim or clean)
     - The line is written to memory as read and entered in the poison table
       (section 8.3).
     - ERR_UNCORR
   * - Poison table full
     - The line is written back without an entry. STATUS.POISON_FULL is set.
     - POISON_FULL
   * - Double-bit error in a tag or state entry
     - The way reads as invalid, and the row write of the next operation of
       the set that leaves S4 stores it invalid. A double-bit error in the
       state entry also clears the state. One in the tag entry alone leaves
       the state as stored, so a fill pending for the way keeps it. Its data is
       lost if it was dirty. The request that found it is served as a miss.
       Because the dirty bit is not trusted, the loss is reported as
       TAG_UNCORR and not as LOST_DATA.
     - ERR_UNCORR
   * - Single-bit error in a victim-buffer word
     - Corrected on read-out, reported as DATA_CORR.
     - None
   * - Double-bit error in a victim-buffer word
     - Handled as uncorrectable dirty data leaving the array: the row is
       written as read and the line is poisoned.
     - ERR_UNCORR
   * - Single-bit error in an MSHR line-buffer word (fill data or merged
       write bytes)
     - Corrected on every read-out that uses the word (the delivery of a
       beat to a waiting read, the fill write into the data array, the read
       of the row for a merging partial store, or the send to memory), which
       reports DATA_CORR. A merged-write row is written back corrected by
       the first read-out that corrects it, so an upset there is reported
       once. A fill beat is not written back, and an upset in it is reported
       by each read-out that uses it. A read-out reports one event however
       many words it corrects, and only the uncorrectable one if it also
       finds an uncorrectable word.
     - None
   * - Double-bit error in an MSHR fill word (clean data)
     - A read that takes the beat from the buffer gets SLVERR on that
       transfer and is not refetched, unlike a read of a clean line in the
       data array. DATA_UNCORR_CLEAN is reported. A read takes the beat from
       the buffer when the beat is already there as the read merges, or when
       it is not the first read waiting for the beat. The first one normally
       takes it directly from memory. If the fill write into the data array
       finds the word, the line is not allocated and the MSHR completes as
       if memory had answered SLVERR: the way is invalidated, merged write
       bytes are written to memory with their byte enables, and later reads
       miss and fetch the line again. No FILL_RESP is logged. A fill word
       whose bytes are all overwritten by merged writes is not used and not
       reported.
     - None
   * - Double-bit error in an MSHR merged-write word (dirty data)
     - A read merged after a write gets SLVERR on the transfers of that beat,
       or of both beats if the word holds the byte enables, and
       DATA_UNCORR_DIRTY is reported. A later partial store keeps the word
       uncorrectable and its bytes in that word are lost, unless it covers
       the whole word (all 64 bytes for the byte-enable word). Either way the
       store reports DATA_UNCORR_DIRTY. When the fill is written, the line is
       not allocated. The row, data and byte enables alike, is written to
       memory as read and poisoned, as uncorrectable dirty data leaving the
       array is. A no-allocate write's row is handled
       the same way. The row of an allocating MSHR is used only once a write
       has merged into it, and the first write starts from an empty row, so
       an error in the row before then has no effect.
     - ERR_UNCORR
   * - Memory SLVERR or DECERR on a fill read
     - Waiting reads get that response on the transfers that use the failed
       beat. The line is not allocated, and merged write bytes are written to
       memory with their byte enables.
     - None
   * - Memory SLVERR or DECERR on a fill-error write
     - The merged bytes are lost.
     - LOST_DATA
   * - Memory SLVERR or DECERR on a write-back or no-allocate write
     - The data is lost. The write's B was already OKAY.
     - LOST_DATA
   * - Memory R or B with no operation outstanding under its ID, or RLAST
       that differs from the beat count
     - The response is dropped, or the beat is passed with LAST from the
       count (section 4.4). An operation whose response was dropped never
       completes.
     - MEM_RESP
   * - Non-secure APB write, write to a read-only register, or access to an
       unmapped or misaligned address
     - PSLVERR, no effect, read data zero
     - None
   * - Non-secure APB read of a secure-read register
     - PSLVERR, read data zero
     - None
   * - AxLOCK exclusive access
     - Served as a normal access with OKAY
     - None
   * - Burst crossing a 4 KiB boundary
     - Not checked, result undefined
     - None

10 Reset and initialization
===========================

The block has one clock domain and one reset. rst_n is synchronous and active
low, and it must be held low for at least one clock cycle. It is registered
once at the top of the block and once more for each unit, so every register
of the block takes the reset two cycles after rst_n. Reset ends at the second
clock edge that samples rst_n high. Cycles after reset are numbered from
cycle 0, which ends at the first edge that samples rst_n high, so reset ends
with cycle 1. A reset clears all control state in one cycle. RAM contents
are not reset. A reset of the block is also a reset of the AXI4 masters and
memory models and of the APB4 master attached to it, as AXI4 requires, and
transactions in flight are dropped on both sides.

No port accepts a transfer while the logic behind it is in reset. While rst_n
is low, ARREADY, AWREADY, WREADY and PREADY are low. From the first clock edge
at which rst_n is sampled low until reset ends, these ready outputs, RVALID,
BVALID, all memory port VALID signals, RREADY and BREADY of the memory ports,
and irq are low. The other outputs have no reset value, apart from the
memory-port fields that section 2.4 gives as constant. Each of them carries
meaning only with its VALID, or for PRDATA and PSLVERR in an access phase
with PREADY high. The effect of a reset on each part of the block is listed
below.

===================================  =========================================
Part                                 After reset
===================================  =========================================
Requester ports                      Idle. No transaction outstanding. AR and
                                     AW accepted from the cycle in which
                                     STATUS.INIT_DONE is set.
Memory ports                         Idle. No operation outstanding.
APB4                                 Accepts transfers from the end of reset.
                                     The first setup phase must be in cycle
                                     2 or later.
Registers                            Reset values of section 11
QoS maps                             All entries partition 0
Partition settings                   Shadow and active at reset values,
                                     EPOCH 0, COMMIT clear, timers off
Region table                         All entries disabled
Counters, error log, IRQ_STATUS      Zero
Maintenance                          Idle, MAINT_BUSY low. An operation,
                                     reclaim walk or remap cut by the reset
                                     is not resumed.
Poison tables                        Empty. A line poisoned before the
                                     reset is read with the memory's data
                                     and OKAY.
Tag and state arrays                 Swept invalid after reset. Cached data,
                                     dirty lines included, is lost.
Data array, MSHR line buffers,       Not reset. Never read before written.
victim buffers, reorder buffers
===================================  =========================================

After reset each slice sweeps its tag and state arrays, writing one set
invalid per cycle. The sweep takes NUM_SETS cycles (512 at full size, 64 in
the layout build), and all slices sweep in parallel. STATUS.INIT_DONE is set
from cycle NUM_SETS + 3 (515 at full size, 67 in the layout build), so a read
of STATUS returns it set when its setup phase is in that cycle or later, and
clear when it is earlier. ARREADY and AWREADY rise in the same cycle, so an AR
or AW presented earlier has its handshake in cycle NUM_SETS + 3 and then
completes normally.

11 Register map
===============

11.1 Access rules
-----------------

The registers occupy 0x0000 to 0x06FF of the APB4 space, and all transfers
complete with zero wait states. An access is secure when PPROT[1] is 0, and
PPROT[0] and PPROT[2] are ignored. All writes must be secure. A non-secure
write is refused with PSLVERR and has no effect. Registers marked secure-read
in the tables below refuse non-secure reads with PSLVERR and return zero. An
access to an unmapped address or with PADDR[1:0] not zero, and a write to a
read-only register, are refused with PSLVERR, and read data is zero. Bits not
listed read as zero and ignore writes. A write changes only the bytes whose
PSTRB bit is set, except that a write to a WC register clears all of it, and
takes effect at the end of its access phase. A read returns the value that the
register holds in the cycle of its setup phase, so a change in the access
phase is not seen until the next read.

The access codes used in the tables are listed below.

=====  =======================================================================
Code   Meaning
=====  =======================================================================
RO     Read only
RW     Read and write
WO     Write only, reads return zero
W1S    Writing 1 sets the bit, writing 0 has no effect
W1C    Writing 1 clears the bit, writing 0 has no effect
WC     Any write clears the register, also with PSTRB zero
CMD    Writing 1 starts an operation, reads return 1 while it runs
=====  =======================================================================

The SR and SW columns give whether a read and a write must be secure. A write
to a read-only register is refused for all requesters, shown as n/a.

11.2 Global registers
---------------------

The global registers are listed below. BUILD reads 0x09040408 in the full
build, 0x06010402 in the layout build and 0x09010101 in the single build.

======  ==============  =====  ===========  ====  ==============  ===  ===
Offset  Register        Bits   Field        Acc   Reset           SR   SW
======  ==============  =====  ===========  ====  ==============  ===  ===
0x0000  ID              31:0   ID           RO    0x4D4E4443      no   n/a
0x0004  VERSION         31:0   VERSION      RO    0x00010000      no   n/a
0x0008  BUILD           7:0    SLICES       RO    NUM_SLICES      no   n/a
0x0008  BUILD           15:8   PORTS        RO    NUM_PORTS       no   n/a
0x0008  BUILD           23:16  MEM_PORTS    RO    NUM_MEM_PORTS   no   n/a
0x0008  BUILD           31:24  LOG2_SETS    RO    log2(NUM_SETS)  no   n/a
0x000C  GEOMETRY        7:0    WAYS         RO    NUM_WAYS        no   n/a
0x000C  GEOMETRY        15:8   MSHRS        RO    NUM_MSHRS       no   n/a
0x0010  STATUS          0      INIT_DONE    RO    0               no   n/a
0x0010  STATUS          1      DRAIN_BUSY   RO    0               no   n/a
0x0010  STATUS          2      REMAP_BUSY   RO    0               no   n/a
0x0010  STATUS          3      MAINT_BUSY   RO    0               no   n/a
0x0010  STATUS          4      POISON_FULL  RO    0               no   n/a
0x0010  STATUS          5      GEN          RO    0               no   n/a
0x0014  CTRL            0      PART_EN      RW    0               no   yes
0x0018  EPOCH_ADVANCE   7:0    PARTITIONS   WO    0               no   yes
0x001C  COMMIT          7:0    PARTITIONS   W1S   0               no   yes
0x0020  IRQ_STATUS      0      ERR_UNCORR   W1C   0               no   yes
0x0020  IRQ_STATUS      1      LOST_DATA    W1C   0               no   yes
0x0020  IRQ_STATUS      2      POISON_FULL  W1C   0               no   yes
0x0020  IRQ_STATUS      3      MAINT_DONE   W1C   0               no   yes
0x0020  IRQ_STATUS      4      MEM_RESP     W1C   0               no   yes
0x0024  IRQ_ENABLE      4:0    ENABLE       RW    0               no   yes
0x0030  MAINT_CTRL      1:0    OP           RW    0               no   yes
0x0030  MAINT_CTRL      3:2    KIND         RW    0               no   yes
0x0030  MAINT_CTRL      31     START/BUSY   CMD   0               no   yes
0x0034  MAINT_BASE_LO   31:6   ADDR[31:6]   RW    0               no   yes
0x0038  MAINT_BASE_HI   7:0    ADDR[39:32]  RW    0               no   yes
0x003C  MAINT_LIMIT_LO  31:6   ADDR[31:6]   RW    0               no   yes
0x0040  MAINT_LIMIT_HI  7:0    ADDR[39:32]  RW    0               no   yes
0x0044  MAINT_SEL       2:0    PART         RW    0               no   yes
0x0044  MAINT_SEL       7:4    WAY          RW    0               no   yes
0x0044  MAINT_SEL       24:16  SET          RW    0               no   yes
0x0044  MAINT_SEL       30:28  SLICE        RW    0               no   yes
0x0048  REMAP_CTRL      3:0    REGION       RW    0               no   yes
0x0048  REMAP_CTRL      30     REFUSED      RO    0               no   n/a
0x0048  REMAP_CTRL      31     START/BUSY   CMD   0               no   yes
0x004C  PF_DISABLE      15:0   REGIONS      RW    0               no   yes
0x0050  ERRLOG_STATUS   0      VALID        W1C   0               yes  yes
0x0050  ERRLOG_STATUS   1      OVERFLOW     RO    0               yes  yes
0x0050  ERRLOG_STATUS   7:4    KIND         RO    0               yes  yes
0x0050  ERRLOG_STATUS   10:8   SLICE        RO    0               yes  yes
0x0050  ERRLOG_STATUS   14:12  PART         RO    0               yes  yes
0x0050  ERRLOG_STATUS   19:16  WAY          RO    0               yes  yes
0x0050  ERRLOG_STATUS   28:20  SET          RO    0               yes  yes
0x0054  ERRLOG_ADDR_LO  31:6   ADDR[31:6]   RO    0               yes  n/a
0x0058  ERRLOG_ADDR_HI  7:0    ADDR[39:32]  RO    0               yes  n/a
======  ==============  =====  ===========  ====  ==============  ===  ===

Bit p of EPOCH_ADVANCE makes an epoch boundary of partition p. Bit p of COMMIT
reads 1 while partition p has a commit pending, and is cleared at p's next
boundary. REMAP_CTRL.REGION is taken from the write that sets START, and reads
return the region of the last remap started. A write without START, or with
START while a remap runs, changes nothing. A START write without PSTRB[0]
starts a remap of region 0, so the START write must write byte 0 as well.
REMAP_CTRL.REFUSED is set when the last remap was not applied because a
poison table held a line of its ranges (section 6.8), and it reads 0 from
the START write of the next remap.
Bit r of PF_DISABLE refuses prefetches into region r (section 6.9). It acts
on the active entry of the region, at once, and a prefetch into no region is
never refused by it.
STATUS.DRAIN_BUSY also reads 1 in the cycle after GEN toggles, because a
prefetch stamped in the last cycle of the previous generation is not yet
seen in that cycle.
ERRLOG_STATUS is writable (to clear VALID and OVERFLOW) while its other fields
are read-only. ERRLOG_ADDR holds the line address of the logged error.

11.3 Partition settings
-----------------------

Partition p (0 to 7) has a block of registers at 0x0100 + 0x20 * p, listed
below with their offsets in the block. The ACTIVE registers show the settings
in force and have the fields of their shadow registers.

======  ===============  =====  ============  ====  ==========  ===  ===
Offset  Register         Bits   Field         Acc   Reset       SR   SW
======  ===============  =====  ============  ====  ==========  ===  ===
0x00    WAY_MASK         15:0   MASK          RW    0xFFFF      yes  yes
0x04    POLICY           0      READ_ALLOC    RW    1           yes  yes
0x04    POLICY           1      WRITE_ALLOC   RW    1           yes  yes
0x04    POLICY           2      STASH_EN      RW    0           yes  yes
0x04    POLICY           7:4    PROT_CAP      RW    0           yes  yes
0x04    POLICY           11:8   MAX_AGE       RW    0           yes  yes
0x04    POLICY           13:12  CLASS         RW    2           yes  yes
0x08    EPOCH_TIMER      31:0   CYCLES        RW    0           yes  yes
0x0C    ACTIVE_WAY_MASK  15:0   MASK          RO    0xFFFF      yes  n/a
0x10    ACTIVE_POLICY    13:0   as POLICY     RO    0x00002003  yes  n/a
0x14    EPOCH            15:0   COUNT         RO    0           yes  n/a
0x18    PREFETCH         0      ENABLE        RW    0           yes  yes
0x18    PREFETCH         13:8   DISTANCE      RW    32          yes  yes
0x1C    ACTIVE_PREFETCH  13:0   as PREFETCH   RO    0x00002000  yes  n/a
======  ===============  =====  ============  ====  ==========  ===  ===

POLICY resets to 0x00002003 and PREFETCH to 0x00002000. EPOCH counts p's
boundaries and wraps at 16 bits. PREFETCH is a shadow register like
WAY_MASK and POLICY, and a commit that changes only PREFETCH is a change of
the active settings (section 6.3). PREFETCH.DISTANCE reads back as written,
and the commit stores the value in force, so ACTIVE_PREFETCH.DISTANCE reads
1 to 32 (section 6.9). A commit whose DISTANCE acts as the one in force
changes nothing.

11.4 QoS maps
-------------

Port q (0 to NUM_PORTS-1) has its QoS map at 0x0200 + 0x40 * q, in 16 words.
Word w, at offset 4 * w, holds entries 8 * w to 8 * w + 7, and entry i is the
partition for {AxUSER[2:0], AxQOS} = i, that is i = 16 * partition ID + AxQOS.
The fields of word w are listed below. Maps of ports at or above NUM_PORTS are
unmapped.

======  ===============  =====  ============  ====  ==========  ===  ===
Offset  Register         Bits   Field         Acc   Reset       SR   SW
======  ===============  =====  ============  ====  ==========  ===  ===
4 * w   QOS_MAP[w]       2:0    ENTRY 8w      RW    0           yes  yes
4 * w   QOS_MAP[w]       6:4    ENTRY 8w+1    RW    0           yes  yes
4 * w   QOS_MAP[w]       10:8   ENTRY 8w+2    RW    0           yes  yes
4 * w   QOS_MAP[w]       14:12  ENTRY 8w+3    RW    0           yes  yes
4 * w   QOS_MAP[w]       18:16  ENTRY 8w+4    RW    0           yes  yes
4 * w   QOS_MAP[w]       22:20  ENTRY 8w+5    RW    0           yes  yes
4 * w   QOS_MAP[w]       26:24  ENTRY 8w+6    RW    0           yes  yes
4 * w   QOS_MAP[w]       30:28  ENTRY 8w+7    RW    0           yes  yes
======  ===============  =====  ============  ====  ==========  ===  ===

11.5 Region table
-----------------

Region r (0 to 15) has its registers at 0x0300 + 0x10 * r, listed below. START,
LIMIT and CTRL form the shadow entry, which goes live only through the remap
sequence of section 6.8. ACTIVE_CTRL shows the enable, pinned flag and slice
of the active entry.

======  ===============  =====  ============  ====  ==========  ===  ===
Offset  Register         Bits   Field         Acc   Reset       SR   SW
======  ===============  =====  ============  ====  ==========  ===  ===
0x0     START            27:0   PAGE          RW    0           no   yes
0x4     LIMIT            27:0   PAGE          RW    0           no   yes
0x8     CTRL             0      ENABLE        RW    0           no   yes
0x8     CTRL             1      PINNED        RW    0           no   yes
0x8     CTRL             6:4    SLICE         RW    0           no   yes
0xC     ACTIVE_CTRL      0      ENABLE        RO    0           no   n/a
0xC     ACTIVE_CTRL      1      PINNED        RO    0           no   n/a
0xC     ACTIVE_CTRL      6:4    SLICE         RO    0           no   n/a
======  ===============  =====  ============  ====  ==========  ===  ===

PAGE is a 4 KiB page number, addr[39:12].

11.6 Counters
-------------

Partition p has its counters at 0x0400 + 0x20 * p, listed below. Offsets 0x18
and 0x1C of each block are unmapped.

======  ===============  =====  ============  ====  ==========  ===  ===
Offset  Register         Bits   Field         Acc   Reset       SR   SW
======  ===============  =====  ============  ====  ==========  ===  ===
0x00    HIT              31:0   COUNT         WC    0           yes  yes
0x04    MISS             31:0   COUNT         WC    0           yes  yes
0x08    BYPASS           31:0   COUNT         WC    0           yes  yes
0x0C    PROT_OVERFLOW    31:0   COUNT         WC    0           yes  yes
0x10    ERR_CORR         31:0   COUNT         WC    0           yes  yes
0x14    ERR_UNCORR       31:0   COUNT         WC    0           yes  yes
======  ===============  =====  ============  ====  ==========  ===  ===

11.7 Poison table
-----------------

Entry e (0 to 3) of slice s has two registers at 0x0500 + 0x20 * s + 0x8 * e,
listed below. Slices at or above NUM_SLICES are unmapped.

======  ===============  =====  ============  ====  ==========  ===  ===
Offset  Register         Bits   Field         Acc   Reset       SR   SW
======  ===============  =====  ============  ====  ==========  ===  ===
0x0     POISON_LO        0      VALID         RO    0           yes  n/a
0x0     POISON_LO        31:6   ADDR[31:6]    RO    0           yes  n/a
0x4     POISON_HI        7:0    ADDR[39:32]   RO    0           yes  n/a
======  ===============  =====  ============  ====  ==========  ===  ===

11.8 Prefetch counters
----------------------

Partition p has its prefetch counters at 0x0600 + 0x20 * p, listed below.
They count as the counters of section 8.1 do. Offsets 0x14 to 0x1C of each
block are unmapped.

======  ===============  =====  ============  ====  ==========  ===  ===
Offset  Register         Bits   Field         Acc   Reset       SR   SW
======  ===============  =====  ============  ====  ==========  ===  ===
0x00    PF_ISSUED        31:0   COUNT         WC    0           yes  yes
0x04    PF_PRESENT       31:0   COUNT         WC    0           yes  yes
0x08    PF_FILLED        31:0   COUNT         WC    0           yes  yes
0x0C    PF_DROPPED       31:0   COUNT         WC    0           yes  yes
0x10    PF_USEFUL        31:0   COUNT         WC    0           yes  yes
======  ===============  =====  ============  ====  ==========  ===  ===

12 Targets and measurement
==========================

Each target below is measured by make test exactly as defined here. A cycle
count between two events is the difference of the clock cycles in which they
occur. A handshake occurs in the cycle in which VALID and READY are both
high. The DRAM model's latency is counted from the AR handshake of a memory
read to its first R beat. Unless a target says otherwise, all requesters
keep RREADY and BREADY high and the DRAM model applies no backpressure.

12.1 Unloaded read hit
----------------------

The latency of a read is the number of cycles from its AR handshake to the
first cycle in which RVALID is high with its ID. With no other traffic in the
block for at least 100 cycles before, a read whose first line request hits
must have a latency of 12 or fewer cycles, for any burst type and size and
any latency class.

12.2 Unloaded miss
------------------

Under the same conditions, a single-line read that misses in a partition that
allocates, with an invalid or clean victim, must have a latency no greater
than the unloaded hit latency measured in the same test plus the DRAM model's
latency for its fill plus 8 cycles. The DRAM model uses a fixed latency for
this test.

12.3 Critical read hits under load
----------------------------------

Each port offers 60% load, which is 0.6 data beats per cycle on average over
the measurement, with R and W beats counted together. Each port issues
single-line INCR transactions of 32-byte transfers, line aligned, two reads
to one write, at random intervals, to uniformly random lines of a 2 MiB
footprint. The CPU port's partition has the critical class. The other ports
use real-time (NPU) and bulk (ISP and bulk port) partitions. Each outstanding
critical read has its own ID. Before the measurement each line of the
footprint is read once. The DRAM model has a fixed latency of 58 cycles.

The measurement takes the latency (section 12.1) of at least 5,000 CPU-port
reads whose serialization record has outcome SER_HIT. Its 99.9th percentile
must be at most 32 cycles and its maximum at most 48 cycles.

12.4 Scheduler wait
-------------------

The wait of a request is the number of cycles from its arrival in a slice
input queue to its first issue into stage S1. It must be at most 64 cycles for
all requests of all classes, while the response queues of the request's
port have space. The scheduler's own test measures it under saturating
critical traffic mixed with bulk requests and all kinds of injected
operations.

12.5 Isolation
--------------

Partitioning is on. Partition 1 (NPU port, real-time class, way mask
0x00FF, read-allocate) runs a fixed trace of 16,384 single-line reads, drawn
once with a fixed seed from a 3 MiB footprint, after a warm-up pass of the same
trace. Partition 2 (bulk port, bulk class, way mask 0xFF00, read and write
allocate) streams 4-line INCR bursts, reads and writes alternating, over
sequential addresses of a 16 MiB footprint disjoint from partition 1's, at 60%
load. The trace is run once with partition 1 alone and once with both. For
each run, the hit rate is the fraction of partition 1's serialized reads with
outcome SER_HIT, and the hit latency is the 99th percentile of the latency
(section 12.1) of those reads. The two hit rates must differ by no more than 2
percentage points, and the 99th-percentile hit latency with the stream must
exceed the one without by no more than 4 cycles.

12.6 Stash
----------

Partitioning is on. The ISP partition (way mask 0x00FF, STASH_EN set,
PROT_CAP 8, MAX_AGE 15) writes a stream of full-line stash writes with a
reader count of 1 to a region pinned to one slice. The NPU partition (way mask
0xFF00) reads each stashed line once, in order, lagging the ISP by fewer lines
than PROT_CAP times NUM_SETS (4,096 at full size), while the bulk port streams
a thrashing pattern at 60% load in a third partition with way mask 0xFF00. A
read of a stashed line counts as a hit when no memory read of that line is
issued between the stash's serialization and the read's. At least 98% of the
NPU's reads of stashed lines must hit.

12.7 Completion bound
---------------------

Each line request completes within T_req cycles of its arrival in a slice,
where completion is the last R beat or the write acknowledgement leaving the
slice. The bound is built from the terms below.

======  ========================================================  ===========
Symbol  Meaning                                                   Full size
======  ========================================================  ===========
L       DRAM model's maximum latency, from the AR handshake to    parameter
        the last R beat, or from the last W beat to B
B       DRAM model's backpressure bound, the longest run of       parameter
        cycles with a VALID high and its READY low on any memory
        channel
S       NUM_SLICES                                                8
M       NUM_MSHRS                                                 32
W       Scheduler wait bound (section 12.4)                       64
P       Most operations waiting in one slice at once (input,      32
        replay and park queues, injected operations)
H       Longest time a hit holds its in-flight entry              24
R       Transfer of a response to its port (2 x 64 lines + 8)     136
======  ========================================================  ===========

A memory operation waits at its memory port behind at most every other MSHR of
the block, each holding a channel for at most two handshakes of B + 1 cycles,
and then takes at most L cycles (T_mem). A write also waits for a write slot.
Waiting writes take slots oldest first, and at most 31 are older, so that
wait ends within T_mem. The per-line rule of section 4.3 adds the earlier
writes of the same line, at most M of them, one per victim-buffer entry, each
taking a slot wait and T_mem (T_line). Such a chain needs the line to be
written back, allocated again by a full-line write and written back again
while its older writes wait, so it does not arise in normal traffic. An MSHR
is held for at most one fill, one write-back up to its last W beat and a
fill-error write, each including that wait, plus two injected fix-up
operations. A request waits in its slice for the requests to
its line ahead of it (at most P), for the MSHR of its line to retire, for a
free MSHR (at most 31 older waiters, so one MSHR lifetime), and for at most
one refetch after an uncorrectable error, which takes the MSHR kept for
refetches within one MSHR lifetime. It then needs its own fill and the
response transfer::

    T_mem  = 2 * S * M * (B + 1) + L
    T_line = 2 * M * T_mem
    T_mshr = 2 * T_line + 5 * T_mem + 2 * (W + 5) + 2 * H
    T_req  = P * (W + 5 + H) + 3 * T_mshr + T_line + T_mem + H + R

    full size:     T_req = 241262 + 464 * L + 237568 * B
    layout build:  T_req =  63086 + 464 * L +  59392 * B
    single build:  T_req =  33390 + 464 * L +  29696 * B

A transaction completes within (A + N + 1) * T_req cycles of its AR handshake,
or for a write of the later of its AW handshake and its last W handshake.
Here N is the number of its line requests, and A is the number of line
requests of earlier transactions of the same port, in any class and on either
channel, that are still outstanding when it is accepted. Each cycle in which
a requester port holds RVALID high with RREADY low, or BVALID high with BREADY
low, extends the bound of that port's transactions by one cycle. The
testbench watchdog checks this bound for each transaction.

12.8 Stash line rate
--------------------

Partitioning is on. The ISP partition (STASH_EN set, MAX_AGE 15) writes a
stream of full-line stash writes to a region pinned to one slice, and its
ways of that slice are first filled with dirty lines, so every stash evicts a
dirty victim. The ISP offers one W beat per cycle. The stashes carry a reader
count of 1 when the NPU reads the lines and 0 when it does not, so that the
protection cap never turns the stream into bypasses.
The rate is the number of the stream's stash records in the slice divided by
the cycles of a window that leaves out the start and the end of the stream.
It must be at least 0.5 line per cycle, and the block must not hold back the
ISP's W channel in the window. The rate is measured twice,
with the stream alone, and with the NPU partition reading each stashed line
once, in order, shortly behind the ISP, when the slice serializes about one
operation per cycle.

12.9 Prefetch coverage
----------------------

One requester port reads eight streams of 256 consecutive whole lines (four
pages each), one stream after another, each starting at a page boundary and
in ascending order, at 0.25 line per cycle, over a footprint that is hashed
across the slices and not in the cache. Its partition has READ_ALLOC set,
ENABLE set and a DISTANCE of 32, and no other traffic runs. A demand line read is covered when its
serialization record is SER_HIT, or SER_MISS_MERGE into an MSHR that a
prefetch allocated. Counting from the fifth line of each stream, at least 90 %
of the demand line reads must be covered. The test also reports the share
that hit, and the mean and 99th-percentile read latency (section 12.3's
measure, per transaction) with ENABLE clear and set, and the same figures for
a stream over a region pinned to one slice, without a limit.

The targets of sections 12.3, 12.4, 12.6 and 12.8 and the line rates of the
stash and miss tests hold with ENABLE set and DISTANCE 32 in every partition
whose CLASS is not critical, with streams in that traffic, and 12.1 and 12.2
are measured as before on an idle block, with no prefetch outstanding. The
stash target of section 12.6 and the stash rate of section 12.8 are measured
with the stash region's PF_DISABLE bit set, and the stash target is reported
once with it clear. The isolation targets of section 12.5 bind the partition
of the fixed trace with its prefetcher off, while the thrashing partition's
prefetcher is on. With both on, the test reports the change of hit rate and
hit latency for a hashed and for a pinned thrashing stream, without a
limit.
