# ============================================================================
# Makefile : build and check the Murphi protocol models
# ============================================================================

BUILD_DIR    ?= /tmp/mnd-model

# The top-level Makefile exports a BUILD_DIR relative to the repository root.
# Only an absolute folder is taken, so that model builds stay out of the tree.
ifneq ($(filter /%,$(BUILD_DIR)),$(BUILD_DIR))
override BUILD_DIR := /tmp/mnd-model
endif

RUMUR        ?= rumur
MODEL_CC     ?= cc
MODEL_CFLAGS ?= -O2 -mcx16 -pthread

# Liveness replaces the stuttering deadlock check, because a finished model
# has no enabled rule and would be reported as a deadlock.
RUMUR_FLAGS  := --threads 1 --deadlock-detection off --colour off

MODELS       := mnd_slice_msg mnd_lookup_pipe
MODEL_RUNS   := $(addprefix run-,$(MODELS))

.PHONY: all faults clean $(MODEL_RUNS)
.SECONDARY:

all: $(MODEL_RUNS)

$(BUILD_DIR):
	mkdir -p $@

$(BUILD_DIR)/%.c: %.m | $(BUILD_DIR)
	@command -v $(RUMUR) > /dev/null || { echo "$(RUMUR) not found (Debian package rumur)"; exit 1; }
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD_DIR)/%: $(BUILD_DIR)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $<

# ============================================================================
# Model runs
# ============================================================================

$(MODEL_RUNS): run-%: $(BUILD_DIR)/%
	@start=$$(date +%s); \
	$< > $(BUILD_DIR)/$*.log 2>&1; status=$$?; \
	finish=$$(date +%s); \
	summary=$$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $(BUILD_DIR)/$*.log | tr -s ' \t' ' ' | sed 's/\.$$//'); \
	if [ $$status -eq 0 ] && grep -q 'No error found' $(BUILD_DIR)/$*.log; then \
	  echo "PASS $*:$$summary, $$((finish - start)) s wall"; \
	else \
	  echo "FAIL $* (log in $(BUILD_DIR)/$*.log)"; \
	  sed -n '/error trace for the error/,/^End of the error trace/p' $(BUILD_DIR)/$*.log | head -n 40; \
	  grep -E 'not hit|violated|failed' $(BUILD_DIR)/$*.log; \
	  exit 1; \
	fi

# ============================================================================
# Deliberate test faults
# ============================================================================

# Each fault is applied with sed to a copy of its model and must make the
# check fail with the listed message.

FAULTS := msg-fill-order msg-write-order msg-merge-order msg-clean-miss \
          msg-error-read-out msg-walk-mshr msg-fill-poison msg-fill-slots \
          msg-replace-busy pipe-forward-s1 pipe-s4-line pipe-s4-mshr \
          pipe-s4-hit pipe-close pipe-park-wake pipe-s5-hold msg-pf-min-free \
          msg-pf-waiter pipe-pf-s5-way pipe-pf-part pipe-pf-s5-mshr \
          pipe-pf-s5-park pipe-pf-row

fault.msg-fill-order.model     := mnd_slice_msg
fault.msg-fill-order.sed       := /rule "fill issue"/,/==>/s@& write_order.*count = 0@\& true@
fault.msg-fill-order.error     := no read and write of one line outstanding at memory

fault.msg-write-order.model    := mnd_slice_msg
fault.msg-write-order.sed      := /rule "write-back issue"/,/==>/s@& order_head(.*@\& true@
fault.msg-write-order.error    := clean completed while memory held stale data

fault.msg-merge-order.model    := mnd_slice_msg
fault.msg-merge-order.sed      := /^function can_merge/,/^end;/s@ & mshrs.m..phase != P_LATE_READS@@
fault.msg-merge-order.error    := read returned data other than the last write before it

fault.msg-clean-miss.model     := mnd_slice_msg
fault.msg-clean-miss.sed       := /^procedure start_drain/,/^end;/s@:= exists l@:= false \& exists l@
fault.msg-clean-miss.error     := clean completed while memory held stale data

fault.msg-error-read-out.model := mnd_slice_msg
fault.msg-error-read-out.sed   := /rule "fill error fix-up"/,/==>/s@& mshrs.m..victim != V_READ@\& true@
fault.msg-error-read-out.error := victim is fill pending or still being read out

fault.msg-walk-mshr.model      := mnd_slice_msg
fault.msg-walk-mshr.sed        := /^procedure start_drain/,/^end;/s@:= exists l@:= x < MSHR_COUNT \& exists l@
fault.msg-walk-mshr.error      := clean completed while memory held stale data

fault.msg-fill-poison.model    := mnd_slice_msg
fault.msg-fill-poison.sed      := s@fill_poison := last_write_poison.*;@fill_poison := false;@
fault.msg-fill-poison.error    := read of a lost line answered OKAY

fault.msg-fill-slots.model     := mnd_slice_msg
fault.msg-fill-slots.sed       := /rule "fill issue"/,/==>/s@& write_order.*count = 0@\& !exists s : wslot_t do write_messages[s].valid \& write_messages[s].line = mshrs[m].line end@
fault.msg-fill-slots.error     := read returned data other than the last write before it

fault.msg-replace-busy.model   := mnd_slice_msg
fault.msg-replace-busy.sed     := /^function array_busy/,/^end;/s@ | requests.r..status = R_REPLACING@@
fault.msg-replace-busy.error   := victim is fill pending or still being read out

fault.pipe-forward-s1.model    := mnd_lookup_pipe
fault.pipe-forward-s1.sed      := /forward the written row/,/read := row;/s@read := row;@read := read;@
fault.pipe-forward-s1.error    := fill-pending line chosen as victim

fault.pipe-s4-line.model       := mnd_lookup_pipe
fault.pipe-s4-line.sed         := /^function s5_claims_line/,/^end;/s@return s5_passes()@return false \& s5_passes()@
fault.pipe-s4-line.error       := fill-pending line without its MSHR in S4

fault.pipe-s4-mshr.model       := mnd_lookup_pipe
fault.pipe-s4-mshr.sed         := /^function s5_takes_mshr/,/^end;/s@return stages@return false \& stages@
fault.pipe-s4-mshr.error       := S5 has no MSHR for a miss passed by S4

fault.pipe-s4-hit.model        := mnd_lookup_pipe
fault.pipe-s4-hit.sed          := /^function s4_hit_way/,/^end;/s@return stages.4..row.w..state@return false \& stages[4].row[w].state@
fault.pipe-s4-hit.error        := S5 cannot carry out a hit decided in S4

fault.pipe-close.model         := mnd_lookup_pipe
fault.pipe-close.sed           := /^function s5_merges/,/^end;/s@return stages@return false \& stages@
fault.pipe-close.error         := S5 cannot carry out a merge decided in S4

fault.pipe-park-wake.model     := mnd_lookup_pipe
fault.pipe-park-wake.sed       := s@woken := wake_seen | wake_last@woken := false@
fault.pipe-park-wake.error     := liveness property "every request completes" violated

fault.pipe-s5-hold.model       := mnd_lookup_pipe
fault.pipe-s5-hold.sed         := /^function s4_line_held/,/^end;/s@if s5 != r & requests@if false \& requests@
fault.pipe-s5-hold.error       := same-line requests from one port serialized out of order

fault.msg-pf-min-free.model      := mnd_slice_msg
fault.msg-pf-min-free.sed        := s@PF_MIN_FREE   : 2;@PF_MIN_FREE   : 1;@
fault.msg-pf-min-free.error      := prefetch took the last free MSHR

fault.msg-pf-waiter.model        := mnd_slice_msg
fault.msg-pf-waiter.sed          := /^function prefetch_decision/,/^end;/s@if mshr_waiter_parked() then@if false \& mshr_waiter_parked() then@
fault.msg-pf-waiter.error        := prefetch took an MSHR ahead of a parked request

fault.pipe-pf-s5-way.model       := mnd_lookup_pipe
fault.pipe-pf-s5-way.sed         := /^function s5_busy_way/,/^end;/s@return stages.5..way = w;@return false;@
fault.pipe-pf-s5-way.error       := victim has a data-array operation in flight

fault.pipe-pf-part.model         := mnd_lookup_pipe
fault.pipe-pf-part.sed           := /^function s4_candidate/,/^end;/s@ & (!part_en | current.w..state = W_INVALID | current.w..owner = p)@@
fault.pipe-pf-part.error         := prefetch evicted a line of another partition

fault.pipe-pf-s5-mshr.model      := mnd_lookup_pipe
fault.pipe-pf-s5-mshr.sed        := /^function decide_prefetch/,/^end;/s@if s5_takes_mshr() \& free > 0 then@if false then@
fault.pipe-pf-s5-mshr.error      := prefetch took the last free MSHR

fault.pipe-pf-s5-park.model      := mnd_lookup_pipe
fault.pipe-pf-s5-park.sed        := /^function s4_mshr_waiter/,/^end;/s@if stages.5..valid \& !stages.5..fixup \& stages.5..outcome = O_PARK_MSHR then@if false then@
fault.pipe-pf-s5-park.error      := prefetch took an MSHR ahead of a parked request

fault.pipe-pf-row.model          := mnd_lookup_pipe
fault.pipe-pf-row.sed            := /^function s4_row/,/^end;/s@elsif stages.5..outcome = O_PF_ALLOCATE | s5_needs_victim() then@elsif s5_needs_victim() then@
fault.pipe-pf-row.error          := S5 cannot carry out a hit decided in S4

FAULT_RUNS := $(addprefix fault-,$(FAULTS))

.PHONY: $(FAULT_RUNS)

faults: $(FAULT_RUNS)

$(FAULT_RUNS): fault-%: | $(BUILD_DIR)
	@model=$(fault.$*.model).m; \
	copy=$(BUILD_DIR)/fault-$*.m; \
	sed -e '$(fault.$*.sed)' $$model > $$copy; \
	if cmp -s $$model $$copy; then echo "FAIL fault $*: not applied to $$model"; exit 1; fi; \
	$(RUMUR) $(RUMUR_FLAGS) --output $(BUILD_DIR)/fault-$*.c $$copy > $(BUILD_DIR)/fault-$*.build 2>&1 || \
	  { echo "FAIL fault $*: model does not build"; cat $(BUILD_DIR)/fault-$*.build; exit 1; }; \
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(BUILD_DIR)/fault-$* $(BUILD_DIR)/fault-$*.c || exit 1; \
	if $(BUILD_DIR)/fault-$* > $(BUILD_DIR)/fault-$*.log 2>&1; then \
	  echo "FAIL fault $*: model still passes"; exit 1; \
	fi; \
	if grep -qF '$(fault.$*.error)' $(BUILD_DIR)/fault-$*.log; then \
	  echo 'PASS fault $*: $(fault.$*.error)'; \
	else \
	  echo "FAIL fault $*: expected '$(fault.$*.error)' (log in $(BUILD_DIR)/fault-$*.log)"; exit 1; \
	fi

clean:
	rm -rf $(BUILD_DIR)
