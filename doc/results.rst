..
   ============================================================================
   results.rst : measured results of releases 1.0 and 1.1
   ============================================================================

===========================
Minden-LLC Measured Results
===========================

This chapter gives the measured figures with the make target that measured
each and the way it was measured. Sections 1 to 8 hold the figures of
release 1.0, taken on its RTL, RTL commit 454e3e4. Of these, ``make test``,
``make coverage``, the mutant rows and ``make formal-ci`` were run by
``.ci/run`` on a clean clone of commit 7c885d3, which holds that RTL and its
bound checkers, and the excerpts of its synthesis, layout, equivalence and
netlist runs are kept in ``tools/logs/`` at commit 449d17d. Section 9 gives
the figures of the stream prefetcher and section 10 the sign-off runs on the
current RTL. Limits are the requirements' figures.

1 Tests
=======

``make test`` runs every row of ``dv/tests.list`` on the full, layout and
single builds, some from a random initial state, with every bound checker and
assertion on. Rows of one build share one compiled design, and a run ends at
its first failed check. The run of the final ``.ci/run`` gave the figures
below.

==============================  ===============================================
Item                            Figure
==============================  ===============================================
Tests                           161 (45 unit, 116 top-level)
Passed                          159
Listed known failures           2 (``top_stash_rate``,
                                ``top_stash_rate_pairs``)
CPU time                        2,753 CPU-seconds
==============================  ===============================================

The latency targets are taken with the DRAM model's latency fixed at 58
cycles. The unloaded miss limit is the measured hit latency plus the DRAM
latency plus 8 cycles. The measurement definitions are in the interface
specification, section 12.

The isolation run (``top_isolation``) gives partition 1 a hit rate of
99.73 % on its trace both alone and beside the stream, with a 99th percentile
of 33 cycles in both. Its trace is smaller than its ways and the stream runs
in a lower class, so ``top_isolation_thrash`` adds a trace of 12 lines per set
against 8 ways with a 16 MiB write-allocate stream in the trace's own class.
There the trace hits 67.79 % alone and 67.44 % beside the stream (35 basis
points), with a 99th percentile of 28 and 29 cycles, while the stream writes
back 3,616 dirty lines.

The memory side of one slice is measured by ``top_alloc_miss_rate`` and
``top_alloc_slot_budget`` (full-line stashes with a dirty victim each). In
``top_alloc_miss_rate`` all four ports read consecutive lines of a region
pinned to one slice in 8-line INCR bursts, with up to six bursts outstanding
per port, in a partition with one way. Each pass reads NUM_SETS lines, one
per set, so every read misses and evicts the line of the pass before. The
DRAM model answers in 58 cycles without backpressure. With clean victims
each measured pass follows a read pass, and with dirty victims it follows a
full-line write pass over the NUM_SETS lines before it, so every miss writes
a line back. The rate is taken over the middle three quarters of a pass's
misses and averaged over two passes. The figures of both tests are listed
below against the budget of 0.5 line per cycle per slice.

==============================================  ========  ======
Measurement                                     Measured  Budget
==============================================  ========  ======
Read misses per cycle, clean victims            0.361     0.5
Read misses per cycle, dirty victims            0.349     0.5
Reads and full-line writes, dirty victims       0.507     0.5
Partial rewrites of lines just evicted          0.403     0.5
Stashes with a dirty victim, write latency 58   0.500     0.5
Average read-miss MSHR life, clean victims      81.8      cycles
Average read-miss MSHR life, dirty victims      82.6      cycles
Write slots in use at 0.5 write-back per cycle  34 of 64  peak
==============================================  ========  ======

An allocating read miss holds its MSHR for 79 cycles when unloaded (S5 at
cycle 0, AR at the memory port at 4, first R beat at 62, second beat in the
line buffer at 66, entry closed at 67, fill write at 69 to 70, fill-done
fix-up loaded at 71 and freed at its S5 at 78). With 31 MSHRs open to
requests, that life gives at most 31 / 79 = 0.39 misses per cycle. A dirty
victim is read on the array's victim port at allocation and adds about one
cycle. The stash stream reaches 0.5 with the NPU idle and 0.333 with the NPU
reading each line behind it, when the slice is asked for 1.0 line per cycle
(section 6 of the README).

The memory ports' response check is run by ``top_mem_resp_stray`` (full
build) and ``top_mem_resp_stray_layout`` (two slices, two memory ports),
which inject 36 rounds of stray R beats and B responses (idle IDs, IDs of
another memory port or channel, a read ID with bit 5 set, slices the build
lacks, repeated B, third beats) under traffic on all four requester ports,
by ``top_mem_resp_last`` (RLAST early and missing) and by
``top_mem_resp_reset`` (a lost read ended by reset). Every read is checked by
the reference model, and the error log, IRQ_STATUS.MEM_RESP and irq are
checked after each injection.

2 Coverage
==========

``make coverage`` builds the top-level testbench once in Verilator with line,
branch and cover-point coverage and runs the top-level tests of
``dv/coverage/runs.list`` on it, with fixed seeds and zero initial values.
The exclusions, each with its reason, are in ``dv/coverage/exclusions.list``.

==============================  ===============================================
Item                            Figure
==============================  ===============================================
Lines                           96.4 % (1,590 of 1,649), target 90 %
Branches                        96.8 % (1,055 of 1,090), target 90 %
Cover points                    74 of 74 hit, none listed as known
Runs                            20 top-level runs of the layout build
CPU time                        727 CPU-seconds, 324 in the build and 404 in runs
==============================  ===============================================

3 Mutants
=========

``make mutants`` applies each row of ``dv/mutants/mutants.tsv``, a table of
deliberate one-line test bugs, to a copy of the RTL and runs the test the row
names, which must fail by a check. A row whose fault cannot change the
block's behaviour is proved equal to the RTL by a miter in ``formal/`` and
listed in ``dv/mutants/proved.list``, and at most two rows are waived in
``dv/mutants/waivers.list``.

==============================  ===============================================
Item                            Figure
==============================  ===============================================
Rows                            105
Killed                          100
Proved equal to the RTL         2 (m081, m087)
Waived                          2 (m016, m041)
Open                            1 (m111, ``dv/mutants/open.list``)
CPU time                        467 CPU-seconds of test runs for the 101 rows
                                of the final ``.ci/run``, with the two miters
                                of the proved rows, and 5 for the four rows
                                drawn after it
==============================  ===============================================

4 Formal proofs and protocol models
===================================

``make formal`` runs the SymbiYosys proofs listed with their depths in
``doc/formal.rst``, each checked by its status, so a time-out or an
undecided proof fails. ``make formal-ci`` runs every proof but the per-line
order proof at depth 15, which runs the same harness at depth 12 (task
``short``). In the final ``.ci/run`` every task of ``make formal-ci`` passed, the
longest in 142 s (dnofill), and the control tasks of the two mutant miters
and of the checker reset window failed as they must. The order proof at depth 15 passed in 727 s by ``make
formal-order`` on the release RTL.

``make model`` runs the two Murphi models of ``doc/model.rst``. Both pass
with no error on the release tree: the message model with 608,756 states
and 1,692,429 rules fired in 124 s, and the pipeline model with 995,557
states and 2,022,390 rules fired in 49 s.

5 Synthesis
===========

``make synth`` synthesizes each distinct unit alone at full size, and the top
with the units as black boxes, at high effort with ``tools/synth.tcl`` and
the constraints of ``syn/mnd_llc_synth.sdc`` at 2,604 ps on the ASAP7 slow
corner. Each unit's ports are timed by the split of section 9.5 of the
architecture, so the paths that cross a unit's ports are bounded by that
unit's run. The target passes on the synthesizer's estimate of the layout,
which counts the wires, the clock tree and the buffers that layout puts on
nets of high fan-out. The slack before any buffering, by ideal clocks and
wires by fan-out, is listed beside it. The runs on the release RTL are
listed below. The largest took 2.3 GB and 219 s.

==================  =======  ========  ==========  ==========  ==================================================
Unit                Cells    Estimate  Before      Outputs     Latest path by the estimate
                             ps        buffering   with logic
                                       ps
==================  =======  ========  ==========  ==========  ==================================================
Slice               261,463       4.6      -206.4       1,250  victim valid flag to the victim buffer's write data
Port adapter         62,058       3.5        55.0       2,274  generation input to the old generation flag
Slice router        148,764       6.8       350.7           0  input skid valid to the request ready output
Memory crossbar      45,993       6.0       169.1       2,192  R lane empty flag to the slice's R output
Memory port          10,601      58.4       417.6         335  reset input to the read beat flags
Maintenance engine    1,551     395.0       421.2           0  remap clean start input to its register
Register file        36,790      47.1        70.8         156  remap region register to the remap enable output
Top (units boxed)        92     220.3     1,378.9          42  clock to the memory port's clock pin
==================  =======  ========  ==========  ==========  ==================================================

Every run meets the clock by the estimate, and the synthesizer trades any
time left for area, so the estimate's margins are small by design. Before
buffering the slice misses by 206.4 ps on the hit path's empty-queue bypass,
from the request input through the scheduler's bypass decision to the read
reservation counters of the response queues. That path drives nets of
fan-out 122, 89 and 80 that are left to layout, and the same path meets in
the layout build (section 6). Runs of logically equal RTL moved this figure
by up to 400 ps.

``make synth-whole`` synthesizes the full build in one run at the default
medium effort. On the release RTL it takes 2,698,389 cells (550,850
registers) and 741 CPU-seconds in a peak of 8.8 GB, and meets the clock by
the estimate of the layout with 1.3 ps to spare. Before buffering its worst
path misses by 243.5 ps, from the router's read beat register into port
adapter 1's reorder buffer select, a path between two units that ``make
synth`` bounds from both ends by the port split.

6 Layout
========

``make pnr`` takes the layout build (two slices of 64 sets, one memory port)
unit by unit through OpenROAD-flow-scripts on ASAP7, each unit synthesized
alone and laid out with one configuration (``pnr/config.mk``) and the
constraints of ``syn/mnd_llc.sdc`` at 2,604 ps, with minimum and maximum
delays on every port. The port delays refer to the clock pin of one of the
unit's flip-flops, so they follow the unit's clock tree at each corner. Hold
repair aims 20 ps past zero. Units that the layout build holds several times
are laid out once. The memory port of these figures took its default of eight
slices, not the layout build's two. Slack is taken after extraction of the
routed wires at the slow corner (WC, 0.63 V, 100 C) and the fast corner (BC,
0.77 V, 25 C). The size of each unit on the release RTL is listed below.
Cells are counted after synthesis and after routing (with buffers and taps,
without fill), area and die are in um2 and utilization in percent.

====================  =======  =======  ======  ======  =========  =====  ===
Unit                  Synth.   Routed   Macros  Area    Die        Util.  DRC
====================  =======  =======  ======  ======  =========  =====  ===
``mnd_slice``         265,230  337,409      96  98,672    211,208   47.6    0
``mnd_port_adapter``   64,776   90,343       5  11,947    117,847   10.4    0
``mnd_slice_router``  101,004  246,398       0  20,875  1,332,060    1.6    0
``mnd_mem_xbar``        8,539   22,368       0   2,001     82,864    2.5    0
``mnd_mem_port``       11,171   18,316       0   1,938     32,001    6.3    0
``mnd_maint_engine``    1,006    1,780       0     199        971   27.1    0
``mnd_regfile``        31,366   47,015       0   5,419     45,200   12.5    0
====================  =======  =======  ======  ======  =========  =====  ===

The worst slack of each unit at both corners is listed below in ps. No unit
has a negative slack at either corner, so every total negative slack is zero.

====================  ========  =======  ========  =======
Unit                  WC setup  WC hold  BC setup  BC hold
====================  ========  =======  ========  =======
``mnd_slice``            162.2     38.4     509.0     19.1
``mnd_port_adapter``     145.9     39.7     397.4     10.5
``mnd_slice_router``      99.8     17.6     342.4      6.0
``mnd_mem_xbar``         361.9     40.6     581.3     26.1
``mnd_mem_port``         520.5     46.5     655.4     18.2
``mnd_maint_engine``     549.9     44.9     675.4     18.4
``mnd_regfile``          171.3     58.4     477.6      8.9
====================  ========  =======  ========  =======

Every unit routes with no DRC violation and meets setup and hold at both
corners. The clock trees reach the sinks listed below, with the latency range
at WC that the tree builder reports and the hold buffers that repair added
after the tree and after global routing.

====================  ======  ===================  ========  ============
Unit                  Sinks   Latency ps           Skew ps   Hold buffers
====================  ======  ===================  ========  ============
``mnd_slice``         53,989  477.4 to 846.1          368.7  2,759, 8,494
``mnd_port_adapter``  14,089  179.5 to 479.5          300.0  5,804, 597
``mnd_slice_router``  22,174  1,111.3 to 1,125.2       13.9  7,365, 2,435
``mnd_mem_xbar``       2,623  339.7 to 343.6            3.9  2,532, 170
``mnd_mem_port``       2,597  229.1 to 233.3            4.2  1,316, 191
``mnd_maint_engine``     308  86.3 to 87.4              1.1  187
``mnd_regfile``        6,850  265.8 to 272.4            6.6  5,298, 443
====================  ======  ===================  ========  ============

The slice's and the port adapter's ranges include their macros, whose clock
pins end branches of their own. No register array over the 4,096 bits from
which the RAM wrapper builds an array from macros sits outside the wrapper.

7 Equivalence and gate-level simulation
=======================================

``make equiv-routed`` proves each routed unit netlist equal to the unit's RTL,
both of the release RTL and at the sizes of section 6, with the SRAM macros
compared at their pins. Every register is free in these proofs, so the points
compared are the unit's outputs and the macro input pins. All seven pass: the
slice with 15,702 points in 322 s, the port adapter with 3,022 in 36 s, the
router with 2,486 in 39 s, the register file with 3,029 in 11 s and the other
three in 3 s or less. ``make equiv-top`` proves the top of the layout build,
its reset stages, port gates and wiring, with every unit as a black box, equal
to its RTL (39,868 points, 1,605 outputs and 38,263 box pins, 4 s).
``make equiv`` on the whole layout netlist and ``make equiv-units`` were not
run on this RTL.

``make gatesim`` runs test ``port_order`` on the synthesized layout netlist
(931,411 cells, synthesized in 461 s) from X in four states, without timing.
The test passes in 2,119 cycles, and every handshake output, PREADY, PSLVERR
and irq is known from the first cycle out of reset. The netlist has no
serialization records, so the testbench is built from
``dv/top/tb_top_netlist.f``, whose reference model orders each line request
when its port accepts it, which is exact for a test that sends one
transaction at a time.

8 Continuous integration
========================

The final ``.ci/run`` passed on a clean clone of commit 7c885d3 with an empty
HOME, held to two cores of the build machine (``taskset -c 0,1``, so its
``make`` calls ran two jobs) while other runs used the remaining cores, in
2,890 s (48.2 minutes) of wall time. It installs its packages, runs lint and
elab, then ``make test`` (2,753 CPU-seconds), ``make coverage`` (727),
``make mutants`` (467 of test runs) and ``make formal-ci``. The four mutant
rows added after that run took 5 CPU-seconds more. A last ``.ci/run`` on a
clean clone of the release commit with the README and this chapter, on all
eight cores, passed in 1,358 s with the same test, coverage and mutant
counts.

9 Stream prefetcher
===================

The figures of the per-partition stream prefetcher were taken on RTL commit
ce8b6c9, whose synthesized sources are those of d04e165. Limits are the requirements' figures, and the coverage limit is the
specification's (interface section 12.9).

9.1 Coverage of a stream
------------------------

``top_pf_stream`` (``make test``) reads eight streams of 256 lines, one after
another, at 0.25 line per cycle on one port with a distance of 32, first over
a hashed footprint and then over a region pinned to one slice, each with the
prefetcher off and on. A demand read is covered when it hits or merges into
an MSHR that a prefetch allocated, counted from the fifth line of each
stream. The results are listed below.

===============================  ===========  ==========  =========  =========
Stream                           Covered      Hit         Mean       99th pct.
                                                          latency    latency
===============================  ===========  ==========  =========  =========
Hashed, prefetcher off           0 %          0 %         76         76
Hashed, prefetcher on            97.61 %      1.43 %      60         106
Pinned, prefetcher off           0 %          0 %         76         76
Pinned, prefetcher on            0 %          0 %         76         76
===============================  ===========  ==========  =========  =========

The hashed figure passes the limit of 90 %. Most covered reads merge into a
prefetch's MSHR rather than hit, because the issue limit of each page starts
again at the page boundary and the stamp window holds a partition to 24
prefetches in 88 cycles, so the lead over the demand stream stays short. The
99th percentile is longer with the prefetcher on, because a read that meets
a prefetch's MSHR after its fill has closed parks until the fill-done fix-up
has passed. The pinned stream is not prefetched at all (README section 6):
each of its 1,767 issued prefetches reached S4 after the demand read of its
line and ended present.

9.2 Release targets with prefetching on
---------------------------------------

The rows below rerun the release targets with the prefetcher on and a
distance of 32 in every partition that is not critical, with streams in that
traffic, and the stash region's disable bit set. The isolation rows keep the
trace partition's prefetcher off while the thrashing partition's is on.

==========================================================  ========  =======  ===========================
Target                                                      Measured  Limit    Test
==========================================================  ========  =======  ===========================
Critical read hit at 60 % load, 99.9th percentile           25        32       top_lat_loaded_pf
Critical read hit at 60 % load, maximum                     29        48       top_lat_loaded_pf
Same, footprint twice the capacity, 99.9th percentile       30        32       top_lat_loaded_miss_pf
Same, footprint twice the capacity, maximum                 37        48       top_lat_loaded_miss_pf
Same, partition walks running, 99.9th percentile            25        32       top_lat_maint_pf
Same, partition walks running, maximum                      26        48       top_lat_maint_pf
Bulk wait in the scheduler (cycles)                         38        64       top_sched_wait_pf
Isolation, hit rate change                                  0.00 pp   2 pp     top_isolation_pf
Isolation, 99th percentile hit latency increase             0         4        top_isolation_pf
Same, stream in the trace's class, hit rate change          0.13 pp   2 pp     top_isolation_thrash_pf
Same, stream in the trace's class, latency increase         1         4        top_isolation_thrash_pf
NPU reads of stashed lines that hit                         100.00 %  98 %     top_stash_target_pf
Stash line rate into one slice, ISP alone                   0.500     0.5      top_stash_rate_pf
Same, with the NPU reading each line behind                 0.333     0.5      top_stash_rate_pf
Stashes with a dirty victim each, write latency 58          0.500     0.5      top_alloc_slot_budget_pf
Read misses per cycle of one slice, clean victims           0.362     0.5      top_alloc_miss_rate_pf
Read misses per cycle of one slice, dirty victims           0.350     0.5      top_alloc_miss_rate_pf
==========================================================  ========  =======  ===========================

The stash row with the NPU reading is the release's known limit of a slice
asked for twice its budget, and ``top_stash_rate_pf`` is listed in
``dv/known_failures.list`` with the same reason as ``top_stash_rate``. The
unloaded hit and miss latencies are measured on an idle block, as before.

9.3 Reported without a limit
----------------------------

``make test-report`` runs the rows of ``dv/report.list``, which the
specification asks to be reported without a limit. Each still checks every
read with the reference model. The figures are listed below.

===============================================================  ========
Measurement                                                       Measured
===============================================================  ========
Isolation trace, both prefetchers on, hashed stream: hit rate     0.00 pp
change and 99th percentile latency increase                       and 0
Same, pinned stream                                               0.00 pp
                                                                  and 0
Thrashing trace, both prefetchers on, hashed stream               0.23 pp
                                                                  and 1
Same, pinned stream                                               0.03 pp
                                                                  and 3
NPU reads of stashed lines that hit, stash region's disable      100.00 %
bit clear
===============================================================  ========

With the disable bit clear the NPU's reads still hit, because a line that its
prefetcher fetches ahead of the stash stays in the cache until it is read.
The bit is still set on stash regions, because such a prefetch costs a DRAM
read, and the stash that follows it hits a line of another partition and
leaves it unprotected (architecture section 10.9), which this figure does
not show.

10 Sign-off runs on the current RTL
===================================

The runs below were made on a clean clone of commit 25edb43, whose RTL
commit 423d4e2 gives each router ready toward a port adapter and each read
lane's ready a kept register copy of its skid flag (architecture section
4.2), and whose layout flow repairs hold once more after detailed routing
(below). ``make unit-params`` found each unit of ``pnr/units.mk`` at the
parameters of its instances in the full and layout builds.

``make synth`` passes on every unit at full size by the estimate of the
layout, as listed below in ps. The slice's worst path before buffering runs
from the write-back unit's slot dependence flags into its AR register, and
the port adapter's from the reorder buffer into a read transaction queue.

==================  =======  ========  ==========
Unit                Cells    Estimate  Before
                                       buffering
==================  =======  ========  ==========
Slice               263,498       9.6       -19.3
Port adapter         80,821      14.4       -96.0
Slice router        163,746      20.1       280.5
Memory crossbar      45,993       6.0       169.1
Memory port          10,601      58.4       417.6
Maintenance engine    1,551     395.0       421.2
Register file        44,922       3.5         0.3
Top (units boxed)        92     220.3     1,378.9
==================  =======  ========  ==========

``make synth-whole`` takes 2,812,039 cells in 9.0 GB and 916 CPU-seconds,
and meets by the estimate with 1.8 ps. Before buffering it misses by 413.8
ps in port adapter 3's stream table, from the training candidate's line
register, an inverter of fan-out 135, into an entry's distance register.

The layout flow of section 6 now ends its route step with a hold repair on
the extracted wires (``pnr/route_hold.tcl``). The estimate on global routes
overstated the resistance of long wires, so router outputs that met the
20 ps margin there ended 0 to 5 ps past zero at BC after detailed routing.
One 246 um pin wire took 266 ps in the estimate and 98 ps extracted. The
repair aims at the same 20 ps, places the new cells, and the router
completes their nets around the wires already drawn. ``make pnr`` routes
every unit with no DRC violation and meets setup and hold at both corners,
as listed below in ps.

====================  =======  ========  =======  ========  =======
Unit                  Routed   WC setup  WC hold  BC setup  BC hold
                      cells
====================  =======  ========  =======  ========  =======
``mnd_slice``         334,567     257.9     42.9     542.8     25.5
``mnd_port_adapter``  113,582     151.2     45.7     407.2     25.9
``mnd_slice_router``  292,110      78.8     26.1     311.3     25.7
``mnd_mem_xbar``       22,477     361.8     42.0     579.6     33.3
``mnd_mem_port``       12,470     544.7     65.9     668.5     20.7
``mnd_maint_engine``    1,780     540.9     44.9     673.0     20.1
``mnd_regfile``        57,066     164.5     52.9     429.4     31.3
====================  =======  ========  =======  ========  =======

The router's die is 1,481,460 um2 at 1.7 % utilization, sized for its
18,417 pins. Its worst WC setup path leaves a read beat register for the
port adapter's reorder bypass, whose output time is a fifth of the cycle.
The first ``make pnr`` of this clone stopped in the router's fill step when
the disk ran full, after the slice and the port adapter had passed. A second
``make pnr`` kept those two units and ran the other five.

``make equiv-routed`` proves all seven routed unit netlists equal to their
RTL (the slice with 15,730 points in 214 s, the router with 2,582 in 39 s,
the memory port at two slices with 729), and ``make equiv-top`` proves the top with the units as black boxes
(43,264 points). ``make gatesim`` passes ``port_order`` in 2,119 cycles on
the layout netlist of ``make synth-layout`` (1,028,769 cells, synthesized in
357 s) from X, with every control output known out of reset. The excerpts
are kept in ``tools/logs/``.

``.ci/run`` passed on a clean clone of commit 25edb43 with an empty HOME,
held to two cores (``taskset -c 0,1``) while the runs above used the other
six, in 5,448 s (90.8 minutes). ``make test`` ran 205 tests in 5,770
CPU-seconds, 202 passing and the 3 listed known failures failing. ``make
coverage`` gave 97.1 % of lines, 97.2 % of branches and 91 of 92 cover
points. ``make mutants`` gave 121 of 128 rows killed, 5 proved, 2 waived and
none open. ``make formal-ci`` passed its 15 tasks, the ready_copy proof and
its control among them. ``make formal-order`` (depth 15) passed in 816 s and
``make formal-mshr_cover`` in 588 s on the same clone.
