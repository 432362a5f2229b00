# SymbiYosys proofs at small sizes

SBY ?= sby
FORMAL_BUILD := $(BUILD)/formal

# One run per .sby file, named by its folder and file (cell_alloc/cell_alloc)
FORMAL_JOBS := $(patsubst dv/formal/%.sby,%,$(sort $(wildcard dv/formal/*/*.sby)))

.PHONY: formal formal-check-tool $(addprefix formal-run-,$(FORMAL_JOBS))

# Every task runs even when another fails, so the summary names them all. A task whose
# status file is missing or differs from its expected status (PASS unless the task says
# otherwise) fails the target.
formal: formal-check-tool
	@rm -rf $(FORMAL_BUILD)
	@mkdir -p $(FORMAL_BUILD)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix formal-run-,$(FORMAL_JOBS)) || true
	@failed=0; \
	for job in $(FORMAL_JOBS); do \
	  tasks=$$(cat $(FORMAL_BUILD)/$$job.tasks 2>/dev/null) || tasks=""; \
	  if [ ! -f $(FORMAL_BUILD)/$$job.tasks ]; then \
	    echo "formal: $$job did not start" >&2; failed=1; continue; \
	  fi; \
	  for task in $${tasks:-.}; do \
	    dir=$(FORMAL_BUILD)/$$job; [ "$$task" = . ] || dir=$${dir}_$$task; \
	    status=$$(head -n 1 $$dir/status 2>/dev/null | cut -d ' ' -f 1) || status=""; \
	    secs=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$dir/logfile.txt 2>/dev/null); \
	    expect=$$($(SBY) --dumpcfg dv/formal/$$job.sby $${task/#./} | sed -n 's/^expect *//p' | tr a-z A-Z); \
	    expect=$${expect:-PASS}; \
	    printf 'FORMAL %-40s %-8s %-16s %ss\n' "$${dir#$(FORMAL_BUILD)/}" "$${status:-UNREAD}" "(expected $$expect)" "$${secs:-?}"; \
	    [ -n "$$status" ] && [ "$$status" = "$$expect" ] || failed=1; \
	  done; \
	done; \
	if [ $$failed -ne 0 ]; then echo "make formal: not every task passed, see $(FORMAL_BUILD)" >&2; exit 1; fi

# Copies of a unit with a known fault, for tasks that must fail on them. The copies are found
# through FORMAL_COPIES, and a copy that comes out unchanged stops the run.
FORMAL_COPIES := $(FORMAL_BUILD)/copies
export FORMAL_COPIES

# Eviction as it was before a retired victim was kept from replacing a live evicted count
OB_SEQ_FIXED := (evicted_done_q || (!entry_done_q[victim_q] \&\& !evicted_age[CountBits-1]))
OB_SEQ_OLD := (evicted_done_q || !evicted_age[CountBits-1])

$(FORMAL_COPIES)/old_eviction/tcl_ob_seq.sv: rtl/port/tcl_ob_seq.sv
	@mkdir -p $(dir $@)
	@sed 's/$(subst [,\[,$(subst ],\],$(OB_SEQ_FIXED)))/$(OB_SEQ_OLD)/' $< > $@
	@! cmp -s $< $@ || { echo "make formal: old eviction not found in $<" >&2; rm -f $@; exit 1; }

formal-run-ob_seq/ob_seq: $(FORMAL_COPIES)/old_eviction/tcl_ob_seq.sv

# Sequencer that frees a cell on every finished cell, even with no cell left in the list
SEQ_FREE_GUARDED := assign free = go \&\& cell_done \&\& cells_left_q != '0;
SEQ_FREE_UNGUARDED := assign free = go \&\& cell_done;

$(FORMAL_COPIES)/free_unguarded/tcl_r_sequencer.sv: rtl/reasm/tcl_r_sequencer.sv
	@mkdir -p $(dir $@)
	@sed "s/$(SEQ_FREE_GUARDED)/$(SEQ_FREE_UNGUARDED)/" $< > $@
	@! cmp -s $< $@ || { echo "make formal: guarded free not found in $<" >&2; rm -f $@; exit 1; }

formal-run-cpl_reasm/cpl_reasm: $(FORMAL_COPIES)/free_unguarded/tcl_r_sequencer.sv

# Ordering queues that read RO from the No Snoop bit of the header
$(FORMAL_COPIES)/wrong_ro_bit/tcl_ob_order.sv: rtl/port/tcl_ob_order.sv
	@mkdir -p $(dir $@)
	@sed 's/localparam int unsigned HdrRoBit = 13;/localparam int unsigned HdrRoBit = 12;/' $< > $@
	@! cmp -s $< $@ || { echo "make formal: RO bit not found in $<" >&2; rm -f $@; exit 1; }

formal-run-ob_order/ob_order: $(FORMAL_COPIES)/wrong_ro_bit/tcl_ob_order.sv

# Per-ID chains whose issue keeps the successor bit of the tag's previous life
ORDER_NEXT_CLEARED := has_next_q\[issue_tag_i\] <= 1'b0;

$(FORMAL_COPIES)/next_kept/tcl_reasm_order.sv: rtl/reasm/tcl_reasm_order.sv
	@mkdir -p $(dir $@)
	@sed "/$(ORDER_NEXT_CLEARED)/d" $< > $@
	@! cmp -s $< $@ || { echo "make formal: successor clear not found in $<" >&2; rm -f $@; exit 1; }

formal-run-reasm_order/reasm_order: $(FORMAL_COPIES)/next_kept/tcl_reasm_order.sv

# Per-ID chains whose pop promotes a successor only when it is already done
ORDER_PROMOTE_HEAD := if (promote) at_head_q\[promote_tag\] <= 1'b1;

$(FORMAL_COPIES)/promotion_dropped/tcl_reasm_order.sv: rtl/reasm/tcl_reasm_order.sv
	@mkdir -p $(dir $@)
	@sed "/$(ORDER_PROMOTE_HEAD)/d" $< > $@
	@! cmp -s $< $@ || { echo "make formal: promotion not found in $<" >&2; rm -f $@; exit 1; }

formal-run-reasm_latency/reasm_latency: $(FORMAL_COPIES)/promotion_dropped/tcl_reasm_order.sv

# Barrier whose release sends a commit that passes in its cycle into the queue behind it
BARRIER_PUSH := assign push = commit_valid_i \&\& commit_hold_i;
BARRIER_PUSH_BESIDE := assign push = commit_valid_i \&\& (commit_hold_i || release_head);
BARRIER_PASS := assign pass_valid_o = commit_valid_i \&\& !commit_hold_i;
BARRIER_PASS_BESIDE := assign pass_valid_o = commit_valid_i \&\& !commit_hold_i \&\& !release_head;

$(FORMAL_COPIES)/queued_beside_release/tcl_reasm_barrier.sv: rtl/reasm/tcl_reasm_barrier.sv
	@mkdir -p $(dir $@)
	@sed -e "s/$(BARRIER_PUSH)/$(BARRIER_PUSH_BESIDE)/" -e "s/$(BARRIER_PASS)/$(BARRIER_PASS_BESIDE)/" $< > $@
	@[ "$$(diff $< $@ | grep -c '^>')" = 2 ] || \
	  { echo "make formal: barrier push and pass not found in $<" >&2; rm -f $@; exit 1; }

formal-run-reasm_latency/reasm_latency: $(FORMAL_COPIES)/queued_beside_release/tcl_reasm_barrier.sv

formal-check-tool:
	@command -v $(SBY) > /dev/null || { echo "make formal: $(SBY) not found" >&2; exit 1; }

# Tasks of one file run one after another; --dumptasks lists none for a file without tasks
$(addprefix formal-run-,$(FORMAL_JOBS)): formal-run-%:
	@mkdir -p $(dir $(FORMAL_BUILD)/$*)
	@$(SBY) --dumptasks dv/formal/$*.sby > $(FORMAL_BUILD)/$*.tasks
	@if [ -s $(FORMAL_BUILD)/$*.tasks ]; then \
	  $(SBY) -f --sequential --prefix $(FORMAL_BUILD)/$* dv/formal/$*.sby > $(FORMAL_BUILD)/$*.log 2>&1; \
	else \
	  $(SBY) -f -d $(FORMAL_BUILD)/$* dv/formal/$*.sby > $(FORMAL_BUILD)/$*.log 2>&1; \
	fi
