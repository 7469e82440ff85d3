========================
Minden-LLC Formal Proofs
========================

1 Proofs
========

The proofs of ``formal/`` are run by SymbiYosys on small instances of three
parts of the slice: the data array (4 sets, 2 ways), the victim choice of S4
(4 ways), and the MSHR file with the write-back unit (4 MSHRs, 2 write slots).
The product has 64 write slots per slice, and the harness keeps 2 by
parameter, fewer than its MSHRs, so that writes also wait for a free slot.
The write ID ports of the order properties are 6 bits wide, as in the
product.
Each proof is a harness module (``formal/mnd_fv_*.sv``) that drives the unit
from free inputs under the assumptions its neighbours guarantee, and a
properties module that holds one assertion of one expression per rule. The
miters of mutants proved equal to the RTL are described at the end of this
section, and all but that of m087 run on full-size units.
``make formal-NAME`` runs one proof, and ``make formal`` runs them all.

The split of S4, in which S5 applies the S4 outcome to the slot pool and the
in-flight table, moved no rule of these proofs. The victim choice stays in
S4, whose in-flight inputs now count the entry that S5 takes, and the data
array still receives its hits and their in-flight entries from S5. The
victim, ddone, drelease, dhit and mshr proofs were run again after the split
and passed.

The proofs are listed below with their depth and CPU time. An unbounded proof
holds for every trace. A bounded proof holds for every trace up to its depth
in cycles after reset, and no further. CPU times are from ``make formal-NAME``,
one or two proofs at a time on a loaded machine.

.. list-table::
   :header-rows: 1
   :widths: 12 38 22 14 14

   * - Proof
     - Rules
     - Kind
     - CPU s
     - In CI
   * - victim
     - Victim choice, protection and reader counts, no-fill allocation and
       the prefetch decision in S4
     - Unbounded (induction, logic without state)
     - 2
     - Yes
   * - ddone
     - The data array releases only in-flight entries it holds
     - Unbounded (induction, depth 2)
     - 34
     - Yes
   * - dmiss
     - A miss-path operation waits at most its bound for the banks
     - Unbounded (PDR)
     - 75
     - Yes
   * - drelease
     - A completed hit is released within one turn of the release arbiter
     - Unbounded (PDR)
     - 75
     - Yes
   * - dhit
     - A hit holds its in-flight entry at most 24 cycles, narrow traffic
     - Bounded, depth 32
     - 75
     - Yes
   * - dnofill
     - A no-fill allocation's entry is held, and its row read only by its
       own read-out, until its line is written
     - Bounded, depth 11
     - 265
     - Yes
   * - mshr
     - MSHR ownership, completion and S4 answers, prefetch entries
     - Bounded, depth 20
     - 103
     - Yes
   * - mshr_cover
     - A prefetch entry's whole life, allocation to free, within the depth
       of mshr (task ``cover`` of ``mshr.sby``)
     - Cover, depth 20, reached at step 16
     - 661
     - No
   * - answers
     - Every read target answered exactly once, after its fill
     - Bounded, depth 11
     - 36
     - Yes
   * - order
     - Per-line memory order, no read or write of a line while a write of
       it awaits its B, write IDs and responses
     - Bounded, depth 15
     - 1,002
     - No
   * - order_short
     - The order harness and rules at a shallower bound (task ``short`` of
       ``order.sby``, which shares the file list of order)
     - Bounded, depth 12
     - 58
     - Yes
   * - m081_equiv
     - Mutant m081 (reset value of ``wake_late_q``) equal to the full-size
       slice
     - Unbounded (3-step signal correspondence, then PDR)
     - 307
     - Through ``make mutants``
   * - m081_control
     - The m081 miter with ``s5_decide_valid`` freed from its reset, which
       must fail
     - Counterexample expected, found at step 1
     - 317
     - Through ``make mutants``
   * - m087_equiv
     - Mutant m087 (reset value of ``poisoned_q``) equal to the MSHR file
       at 4 entries, when read beats follow fill requests
     - Unbounded (PDR)
     - 15
     - Through ``make mutants``
   * - m087_control
     - The m087 miter without the read-beat assumption, which must fail
     - Counterexample expected, found at step 1
     - 17
     - Through ``make mutants``
   * - m111_equiv
     - Mutant m111 (reset value of ``promote_match_q``) equal to the
       full-size reorder buffer
     - Unbounded (PDR)
     - 86
     - Through ``make mutants``
   * - m111_control
     - The m111 miter with ``busy_q`` freed from its reset, which must fail
     - Counterexample expected, found at step 1
     - 67
     - Through ``make mutants``
   * - m132_equiv
     - Mutant m132 (reset value of ``s4_row_error_q``) equal to the
       full-size lookup pipeline
     - Unbounded (PDR)
     - 16
     - Through ``make mutants``
   * - m132_control
     - The m132 miter with ``s4_valid`` freed from its reset, which must fail
     - Counterexample expected, found at step 1
     - 18
     - Through ``make mutants``
   * - m136_equiv
     - Mutant m136 (reset value of ``taken_slot_q``) equal to the full-size
       write-back unit
     - Unbounded (3-step signal correspondence, then PDR)
     - 175
     - Through ``make mutants``
   * - m136_control
     - The m136 miter with ``taken_entry_q`` freed from its reset, which
       must fail
     - Counterexample expected, found at step 1
     - 169
     - Through ``make mutants``
   * - window
     - The checker reset window, after a first reset, is the reset and its
       two edges, and its level form is the reset alone
     - Unbounded (induction, depth 8)
     - 1
     - Yes
   * - window_cover
     - Both forms open two and three cycles after a reset in the first cycle
     - Cover, depth 8
     - 1
     - Yes
   * - window_control
     - The window proof without the reset in the first cycle, which must fail
     - Counterexample expected, found at step 2
     - 1
     - Yes
   * - window_quiet
     - The window covers with no reset at all, which must stay unreached
     - Unreached covers expected
     - 1
     - Yes
   * - ready_copy
     - Each ready register of the router's input stages and response
       crossbar equals the complement of its skid flag after the first reset
     - Unbounded (induction, depth 2)
     - 1
     - Yes
   * - ready_copy_control
     - The ready_copy proof on an input stage whose ready register resets
       to 0, which must fail
     - Counterexample expected, found at step 1
     - 1
     - Yes

The mshr proof drives prefetches (``PREFETCH`` of ``formal/mnd_fv_miss.sv``,
set only by ``mshr.sby``, so the answers and order proofs run as before). A
prefetch in S4 is a read of one partition that never merges and never
bypasses. It allocates, as MSHR_ALLOC_FILL with prefetch set and no target,
only a line absent from the tags and the MSHR file, and only where the MSHR
file answers ``s4_pf_free_ok``, ``s4_pf_slice_room`` and the partition's
``s4_pf_part_room``. Demand requests of any partition then merge into it,
and its fill, fill error, victim and fix-up take the paths of any fill. The
properties add that the file's hold and mark equal a shadow built from the
commands (nothing lost or duplicated), that the first demand merge clears
the mark and a read merge into a marked entry is reported useful, that the
hold counts never exceed pf_slice_cap and pf_part_cap (1 and 1 at 4
entries), that ``s4_pf_free_ok`` leaves at least pf_min_free (2) entries
free, that a marked entry holds no read target, that the fill-done fix-up
carries the prefetched flag exactly while the mark is set, and that a marked
entry frees at its retire once its victim's write has left. A bounded proof
cannot show that an entry frees, because the harness's memory may withhold
its answer past the depth. The cover task shows instead that a prefetch
entry is allocated, filled, fixed up, retired and freed within the depth,
and the properties hold on that trace.

The victim proof gives S4 free prefetch answers. Its properties add that a
prefetch never replays or parks, is present exactly when its line hits or
matches an MSHR, an in-flight entry or a marker, is otherwise dropped for the
first rule of the Microarchitecture (section 10.5) that applies, with that
reason and event, and allocates only when no rule applies. A present or
dropped prefetch does not go and sends no MSHR command, so S5 writes no row.
An allocating prefetch replaces an allowed way (not pending, protected or in
flight, and with PART_EN invalid or of its own partition), writes it valid,
clean, pending, unprotected and owned by its partition, and sends
MSHR_ALLOC_FILL. A fill-done fix-up writes the prefetched flag it carries and
then RRPV 3, a demand hit clears the flag, and a demand read hit on a
prefetched way is reported useful.

A mutant that survives because it cannot change what the design does is
proved equal to the RTL by a miter (``formal/mNNN_equiv.sby``). The unit and
its mutated copy, written from the mutant table by ``dv/mutants/apply.sh``,
are built by separate runs of Yosys, so that registers with no name in the
RTL get the same generated name in both. The reader turns the unit's
interface ports into flat ports, and each RAM macro is cut out as an empty
cell (``formal/mnd_fv_macro_cuts.sv``), so that every array is the same free
memory in both copies. The write-back unit's victim buffer is read instead
through the proof model of its macro (``formal/mnd_fv_regfile_32x46.sv``). Every register of both copies except the mutated one
and those that decide whether its value is read is turned into a shared
input for its output and a compared output for its next value. The miter
therefore holds from any common state of the other registers. The kept
registers start at zero in both copies and may be reset in any cycle, and
undefined values are taken as zero in both. The control task frees one kept
register from its reset and must find the difference, so a miter that cannot
tell the two copies apart fails. These proofs compare two designs, so they
have no simulation twin. An equivalence check with eqy was not run.

The four miters below run on full-size units and keep the registers listed.

.. list-table::
   :header-rows: 1
   :widths: 10 18 18 24 30

   * - Mutant
     - Unit
     - Mutated register
     - Kept with it
     - Why its reset value is never read
   * - m081
     - Slice
     - ``wake_late_q`` of the scheduler
     - ``s5_decide_valid`` of the lookup pipeline and the slice's reset
       copies (freed in the control task: ``s5_decide_valid``)
     - Read only by a park decided in the first cycle after reset, and S5
       decides nothing in that cycle
   * - m111
     - Reorder buffer
     - ``promote_match_q``
     - ``busy_q`` (freed in the control task)
     - Read only through ``busy_q``, which the same reset clears
   * - m132
     - Lookup pipeline
     - ``s4_row_error_q``
     - ``s4_valid`` (freed in the control task)
     - Read only under ``s4_valid``, which the same reset clears
   * - m136
     - Write-back unit
     - ``taken_slot_q``
     - ``taken_entry_q`` (freed in the control task)
     - Read only through a bit of ``taken_entry_q``, which the same reset
       clears

The slice of m081 holds every unit, so the S5 register that gates the
scheduler's decisions and the reset copies of both units are the design's
own, and the proof needs no input assumption. The lookup pipeline keeps a
copy of ``s4_line`` for the timing of the MSHR file. That register is exposed
under its port's name and leaves a register with no reader behind, which the
register counts of the m081 and m132 scripts include. The m081 and m136
miters take signal correspondence by 3-step induction (``scorr`` of ABC)
before PDR, because PDR alone had not finished after four minutes on the
write-back unit. The control tasks run a bounded check to depth 3.

Mutant m087 is proved by an earlier form of the miter, ``formal/m087_equiv.sby``,
whose harness (``formal/mnd_fv_mshr_ports.sv``) gives the MSHR file flat
ports at 4 entries, the size of the mshr proof. The flag ``poisoned_q`` is
read only for a memory read beat, and every allocation writes it. The harness
assumes that a beat of an entry arrives only after a fill request took that
entry, while it was free, since the last reset. This holds in the block
because the write-back unit issues a memory read only for a fill request and
the memory ports drop a response whose ID has no read outstanding, and the
mshr proof checks that an allocation takes a free entry. A miter without the
assumption would have to hold the memory ports and the slice together, which
was not tried. The read rule itself is not proved here. No beat is read in
the first cycle of a trace, in either task, because both copies then hold
unknown registers. The control task drops the fill-request assumption and
finds the reset value at step 1.

The bound checkers take their reset from ``rtl/chk/mnd_chk_reset_window.sv``,
which ``formal/window.sby`` proves on its own. The window holds every rule
off until a first reset has been seen, because a run from a random start
state can leave the reset stages high at the first edges. After that first
reset it is exactly the reset and the two edges after it, or the reset alone
in its level form (``EDGES_AFTER`` of 0) for rules on one cycle's values. A
checker that has seen no reset when a run ends fails the run, so the guard
cannot leave a test unchecked. The harness assumes a reset in the first cycle, as the other harnesses do, and
the cover task shows both forms open at steps 2 and 3. The control task drops
the starting reset and must fail, and the quiet task, which never resets,
must leave both covers unreached. The harnesses of the other proofs do not
read the bound checkers, so the window changes none of their results.

The router's input stages and response crossbar drive each ready toward a
neighbouring unit from a kept register of its own, which is reset to 1 and
loaded with the complement of the skid flag's next value. The ready_copy
harness (``formal/mnd_fv_ready_copy.sv``) holds the demand input stage, the
prefetch input stage with ``WAIT_LIMIT`` set to PF_FIFO_TIMEOUT and one
response crossbar, all at the layout build's two slices, with every input
free. The first reset may come in any cycle, and the harness asserts that
every copy equals the complement of its flag in every cycle after it. It also
reads the bound checkers of the copies (``rtl/chk/mnd_chk_copy.sv``), whose
rule has no window after reset, so their rule is proved as bound. The control
task reads a copy of ``mnd_router_input.sv`` in the run's folder, in which the
sed script of ``formal/ready_copy.sby`` sets the reset value of ``ready_q`` to
0. The run stops with an error unless the script changes exactly one line.

2 Simulation twins
==================

Every property of a proof is also written as a concurrent assertion in a
bound checker module, so that the simulator checks it on the full design.
The checkers are ``rtl/chk/mnd_chk_formal_*.sv``, bound by
``rtl/chk/mnd_formal_bind.sv``, and the no-fill rules of the lookup pipeline
in ``rtl/chk/mnd_chk_lookup.sv``. Every top-level build and the slice
testbench compile them. A twin may be weaker where the design needs a
qualifier the harness supplies by assumption, for example a valid operation
in S4.

With ``+FORMAL_REACH`` a run prints how often each twin's antecedent held,
counted in cycles and summed over the slices. The table below names, for
every property, its twin and the test whose run reached it most often, with
that count. Where one property has two twins, the lower count is given. The
counts come from four runs (``top_random_layout``, ``top_stash_target``,
``top_alloc_wb_held`` and ``top_alloc_wb_order``), each made with
``make test TESTS=NAME SIM_FLAGS='--threads 1 --build-threads 1 --stop-after-errors 1 +FORMAL_REACH'``.
The FIFO checker's count bound holds in every FIFO and was not counted.
The prefetch twins take their signals on checker ports that
``rtl/chk/mnd_formal_bind.sv`` does not connect yet. Until it does, the MSHR
twin sees no prefetch limit, hold or mark, and the victim twin's rules stay
off (``pf_bound`` low), so no top-level run reaches them. The prefetch rows
above come from the two unit testbenches that drive prefetches
(``dv/unit/mshr/tb_mnd_mshr.sv`` and ``dv/unit/lookup/tb_lookup_prefetch.sv``),
each run once with seed 1 and ``+FORMAL_REACH``, with its twin and the
missing connections bound in a local file. Both runs passed.

.. list-table::
   :header-rows: 1
   :widths: 10 24 30 22 14

   * - Proof
     - Property
     - Twin
     - Test
     - Reached
   * - ddone
     - ``a_done_owed``
     - mnd_chk_formal_darray: ``a_done_owed``
     - ``top_stash_target``
     - 20,620
   * - ddone
     - helper lemmas: queue pointers
     - mnd_chk_formal_darray: ``a_queue_pointers``
     - ``top_stash_target``
     - 10,656
   * - ddone
     - helper lemmas: places held, not pending
     - mnd_chk_formal_darray: ``a_place_held``, ``a_pending_held``
     - ``top_stash_target``
     - 10,656
   * - ddone
     - helper lemmas: one place per hit
     - mnd_chk_formal_darray: ``a_place_once``
     - ``top_stash_target``
     - 10,656
   * - ddone
     - helper lemma: queue count
     - mnd_chk_fifo: ``a_count_in_range``
     - ``top_stash_target``
     - not counted
   * - dhit
     - ``a_hit_bound``
     - mnd_chk_formal_darray: ``a_hit_bound``
     - ``top_stash_target``
     - 35,190
   * - drelease
     - ``a_release_bound``
     - mnd_chk_formal_darray: ``a_release_bound``
     - ``top_stash_target``
     - 20,620
   * - dmiss
     - ``a_miss_bound``
     - mnd_chk_formal_darray: ``a_miss_bound``
     - ``top_random_layout``
     - 807
   * - dmiss
     - ``a_wait_tracks``
     - mnd_chk_formal_darray: ``a_wait_tracks``
     - ``top_random_layout``
     - 807
   * - dnofill
     - ``a_nofill_held``
     - mnd_chk_formal_darray: ``a_nofill_held``
     - ``top_stash_target``
     - 12,428
   * - dnofill
     - ``a_nofill_not_read_ahead``
     - mnd_chk_formal_darray: ``a_nofill_not_read_ahead``
     - ``top_stash_target``
     - 8,229
   * - victim
     - ``a_victim_allowed, a_victim_in_range``
     - mnd_chk_formal_victim: ``a_victim_allowed``
     - ``top_stash_target``
     - 16,664
   * - victim
     - ``a_line_kept``
     - mnd_chk_formal_victim: ``a_line_kept``
     - ``top_stash_target``
     - 24,856
   * - victim
     - ``a_readers_iff_protected``
     - mnd_chk_formal_victim: ``a_readers_iff_protected``
     - ``top_stash_target``
     - 24,856
   * - victim
     - ``a_protection_ends_by_rule``
     - mnd_chk_formal_victim: ``a_protection_ends_by_rule``
     - ``top_stash_target``
     - 8,192
   * - victim
     - ``a_readers_rise_by_stash``
     - mnd_chk_formal_victim: ``a_readers_rise_by_stash``
     - ``top_stash_target``
     - 8,192
   * - victim
     - ``a_foreign_read_counts``
     - mnd_chk_formal_victim: ``a_foreign_read_counts``
     - ``top_stash_target``
     - 8,192
   * - victim
     - ``a_cap_kept``
     - mnd_chk_formal_victim: ``a_cap_kept``
     - ``top_stash_target``
     - 8,192
   * - victim
     - ``a_nofill_settled``
     - mnd_chk_formal_victim: ``a_nofill_settled``
     - ``top_stash_target``
     - 12,428
   * - victim
     - ``a_fill_pending``
     - mnd_chk_formal_victim: ``a_fill_pending``
     - ``top_stash_target``
     - 4,236
   * - victim
     - ``a_nofill_entry``
     - mnd_chk_formal_victim: ``a_nofill_entry``
     - ``top_stash_target``
     - 12,428
   * - victim
     - ``a_nofill_writeback, a_nofill_writeback_kind``
     - mnd_chk_formal_victim: ``a_nofill_writeback``
     - ``top_stash_target``
     - 4,096
   * - victim
     - ``a_select_found``
     - mnd_chk_formal_victim: ``a_select_found``
     - ``top_stash_target``
     - 24,856
   * - victim
     - ``a_select_onehot, a_select_candidate``
     - mnd_chk_formal_victim: ``a_select_candidate``
     - ``top_stash_target``
     - 24,856
   * - victim
     - ``a_select_way``
     - mnd_chk_formal_victim: ``a_select_way``
     - ``top_stash_target``
     - 16,664
   * - victim
     - ``a_select_empty_first``
     - mnd_chk_formal_victim: ``a_select_empty_first``
     - ``top_stash_target``
     - 20,760
   * - victim
     - ``a_select_oldest``
     - mnd_chk_formal_victim: ``a_select_oldest``
     - ``top_stash_target``
     - 4,096
   * - victim
     - ``a_pf_never_held``, ``a_pf_present``, ``a_pf_allocated``,
       ``a_pf_event``, ``a_pf_reason``, ``a_pf_idle``
     - mnd_chk_formal_victim: same names
     - ``tb_lookup_prefetch`` (unit)
     - 6
   * - victim
     - ``a_pf_victim_allowed``, ``a_pf_alloc_row``, ``a_pf_alloc_cmd``,
       ``a_pf_fill_mark``, ``a_pf_fill_rrpv``
     - mnd_chk_formal_victim: same names, ``a_pf_fill_rrpv`` within
       ``a_pf_fill_mark``
     - ``tb_lookup_prefetch`` (unit)
     - 1
   * - victim
     - ``a_pf_hit_clears``, ``a_pf_useful_hit``
     - mnd_chk_formal_victim: same names
     - ``tb_lookup_prefetch`` (unit)
     - not counted
   * - victim, dnofill (assumed)
     - in-flight way never a victim
     - mnd_chk_lookup: ``a_nofill_not_victim``
     - ``top_random_layout``
     - 16
   * - dnofill (assumed)
     - no other hit on the row first
     - mnd_chk_lookup: ``a_nofill_not_overtaken``
     - ``top_stash_target``
     - 13,097
   * - mshr
     - ``a_alloc_fresh``
     - mnd_chk_formal_mshr: ``a_alloc_fresh``
     - ``top_stash_target``
     - 8,332
   * - mshr
     - ``a_idle_free``
     - mnd_chk_formal_mshr: ``a_idle_free``
     - ``top_stash_target``
     - 152,808
   * - mshr
     - ``a_unique_line``
     - mnd_chk_formal_mshr: ``a_unique_line``
     - ``top_stash_target``
     - 92,148
   * - mshr
     - ``a_retire_owned``
     - mnd_chk_formal_mshr: ``a_retire_owned``
     - ``top_stash_target``
     - 4,236
   * - mshr
     - ``a_merge_owned``
     - mnd_chk_formal_mshr: ``a_merge_owned``
     - ``top_random_layout``
     - 197
   * - mshr
     - ``a_free_complete``
     - mnd_chk_formal_mshr: ``a_free_complete``
     - ``top_stash_target``
     - 8,184
   * - mshr
     - ``a_targets_fit``
     - mnd_chk_formal_mshr: ``a_targets_fit``
     - ``top_stash_target``
     - 134,196
   * - mshr
     - ``a_no_match_free``
     - mnd_chk_formal_mshr: ``a_no_match_free``
     - ``top_stash_target``
     - 24,856
   * - mshr
     - ``a_match_entry``
     - mnd_chk_formal_mshr: ``a_match_entry``
     - ``top_random_layout``
     - 201
   * - mshr
     - ``a_merge_read_room``
     - mnd_chk_formal_mshr: ``a_merge_read_room``
     - ``top_random_layout``
     - 103
   * - mshr
     - ``a_merge_write_order``
     - mnd_chk_formal_mshr: ``a_merge_write_order``
     - ``top_random_layout``
     - 98
   * - mshr
     - ``a_alloc_room``
     - mnd_chk_formal_mshr: ``a_alloc_room``
     - ``top_stash_target``
     - 24,856
   * - mshr
     - ``a_pf_hold_kept``, ``a_pf_mark_kept``, ``a_pf_slice_cap``,
       ``a_pf_part_cap``, ``a_pf_no_target``
     - mnd_chk_formal_mshr: same names
     - ``tb_mnd_mshr`` (unit)
     - 508
   * - mshr
     - ``a_pf_merge_clears``, ``a_pf_useful``, ``a_pf_fixup_mark``,
       ``a_pf_retire_frees``
     - mnd_chk_formal_mshr: same names
     - ``tb_mnd_mshr`` (unit)
     - 2
   * - mshr
     - ``a_pf_free_kept``
     - mnd_chk_formal_mshr: ``a_pf_free_kept``
     - ``tb_mnd_mshr`` (unit)
     - 36,005
   * - answers
     - ``a_answer_owed``
     - mnd_chk_formal_mshr: ``a_answer_owed``
     - ``top_stash_target``
     - 8,472
   * - answers
     - ``a_answer_last``
     - mnd_chk_formal_mshr: ``a_answer_last``
     - ``top_stash_target``
     - 8,472
   * - answers
     - ``a_answer_filled``
     - mnd_chk_formal_mshr: ``a_answer_filled``
     - ``top_stash_target``
     - 8,472
   * - order
     - ``a_read_after_writes``
     - mnd_chk_formal_order: ``a_read_after_writes``
     - ``top_alloc_wb_held``
     - 3,174
   * - order
     - ``a_write_after_writes``
     - mnd_chk_formal_order: ``a_write_after_writes``
     - ``top_alloc_wb_order``
     - 3,164
   * - order
     - ``a_no_access_awaiting_response``
     - mnd_chk_formal_order: ``a_read_not_awaiting_response``, ``a_write_not_awaiting_response``
     - ``top_random_layout``
     - 167
   * - order
     - ``a_read_requested``
     - mnd_chk_formal_order: ``a_read_requested``
     - ``top_stash_target``
     - 4,236
   * - order
     - ``a_write_requested``
     - mnd_chk_formal_order: ``a_write_requested``
     - ``top_stash_target``
     - 4,096
   * - order
     - ``a_busy_while_open``
     - mnd_chk_formal_order: ``a_busy_while_open``
     - ``top_stash_target``
     - 10,323
   * - order
     - ``a_write_id_free``
     - mnd_chk_formal_order: ``a_write_id_free``
     - ``top_stash_target``
     - 4,096
   * - order
     - ``a_response_owed``
     - mnd_chk_formal_order: ``a_response_owed``
     - ``top_stash_target``
     - 4,096


3 Assumptions and lemmas
========================

The no-fill proof (dnofill) assumes that no fill or victim read of the miss
path reaches the row of a no-fill allocation whose write is owed. The victim
proof shows that a way held in the in-flight table is never a victim, and
``a_nofill_not_victim`` of the lookup checker checks the same in simulation.
The release proof (ddone) is strengthened by lemmas that place every hit
owing a release in exactly one queue row or pipeline stage. These have twins
(``a_queue_pointers``, ``a_place_held``, ``a_place_once``, ``a_pending_held``)
apart from the lemma that the harness's own table of held entries equals the
one of the properties module, which names no signal of the design.
