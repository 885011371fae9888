# ============================================================================
# rules.mk : SymbiYosys jobs on the small builds
# ============================================================================

# Each job copies the harness, the shipped RTL and the include files into its
# own folder and runs one task of one .sby file. A job passes only when sby
# reports PASS, so a failure, an error, a time-out or an unreached cover
# fails the target.
FORMAL_DIR  := $(BUILD)/formal
FORMAL_SV   := $(wildcard formal/*.sv formal/*.svh)
FORMAL_RTL  := $(shell sed -n 's|^\(rtl/[^ ]*\.v\)$$|\1|p' $(RTL_F_FULL))
FORMAL_INC  := rtl/include/jf_params.vh rtl/include/jf_defs.vh

# Each .sby file checks its properties in groups, one task per group, so that
# no job comes near the time limit when the machine carries other load.
# Longest jobs first, by solver time in a make formal run, so that the short
# ones fill in behind them
FORMAL_JOBS := tree_deep_cover_host tree_preload_sp pifo_preload_window tree_deep_sp_ram_nodes \
               pifo_queues pifo_preload_generations pifo_preload_queues tree_deep_sp_order \
               pifo_window tree_deep_host_ram_nodes pifo_preload_heap tree_deep_host_order \
               tree_preload_host pifo_nodes pifo_preload_nodes pifo_preload_accounting \
               pifo_generations pifo_accounting tree_deep_cover_sp pifo_heap \
               tree_deep_host_ff_nodes tree_host tree_deep_sp_ff_nodes tree_sp \
               tree_deep_sp_outputs tree_deep_host_outputs pifo_cover pifo_preload_cover \
               tree_cover_sp tree_cover_host

# The time limit of a job is wall time, so jobs must not crowd each other
# off the cores. At most 4 run at once whatever JOBS is, and none starts
# while the machine has as many runnable processes as cores.
FORMAL_PARALLEL ?= $(shell n=$(JOBS); echo $$((n < 4 ? n : 4)))
FORMAL_LOAD     ?= $(shell nproc)

# Job names of the tasks of one .sby file: prefix, file, tasks
formal_tasks = $(foreach t,$(3),$(eval formal_sby_$(1)_$(t) := $(2))$(eval formal_task_$(1)_$(t) := $(t)))

$(call formal_tasks,pifo,jf_pifo,accounting nodes heap window queues generations)
$(call formal_tasks,pifo_preload,jf_pifo_preload,accounting nodes heap window queues generations)
$(call formal_tasks,tree,jf_tree,host sp)
$(call formal_tasks,tree_preload,jf_tree_preload,host sp)
$(call formal_tasks,tree_deep,jf_tree_deep,host_outputs host_order host_ff_nodes host_ram_nodes \
  sp_outputs sp_order sp_ff_nodes sp_ram_nodes)
$(call formal_tasks,tree_cover,jf_tree_cover,host sp)
$(call formal_tasks,tree_deep_cover,jf_tree_deep_cover,host sp)

formal_sby_pifo_cover            := jf_pifo_cover
formal_task_pifo_cover           :=
formal_sby_pifo_preload_cover    := jf_pifo_preload_cover
formal_task_pifo_preload_cover   :=

SBY ?= sby

.PHONY: formal formal-run

formal-run: $(foreach j,$(FORMAL_JOBS),$(FORMAL_DIR)/$(j).pass)

formal:
	@rm -f $(FORMAL_DIR)/*.pass
	@$(MAKE) --no-print-directory -k -j $(FORMAL_PARALLEL) -l $(FORMAL_LOAD) formal-run || true
	@passed=0; for j in $(FORMAL_JOBS); do \
	  if [ -f $(FORMAL_DIR)/$$j.pass ]; then passed=$$((passed + 1)); else echo "FAIL formal $$j"; fi; \
	done; \
	echo "formal: $$passed of $(words $(FORMAL_JOBS)) jobs passed"; \
	[ $$passed -eq $(words $(FORMAL_JOBS)) ]

# abc bmc3 reports PASS after a resource limit too, so its frame count must
# reach the depth of the job
$(FORMAL_DIR)/%.pass: $(FORMAL_SV) $(wildcard formal/*.sby) $(RTL_SOURCES)
	@rm -rf $(FORMAL_DIR)/$* $@
	@mkdir -p $(FORMAL_DIR)/$*
	@printf '%s\n' $(notdir $(FORMAL_RTL)) > $(FORMAL_DIR)/$*/rtl_files.f
	@{ sed '/^\[files\]/,$$d' formal/$(formal_sby_$*).sby; echo '[files]'; \
	   for f in $(abspath $(FORMAL_SV) $(FORMAL_RTL) $(FORMAL_INC) $(FORMAL_DIR)/$*/rtl_files.f); do \
	     echo $$f; done; } > $(FORMAL_DIR)/$*/job.sby
	@$(SBY) --dumpcfg formal/$(formal_sby_$*).sby $(formal_task_$*) \
	  | sed -n 's/^depth *//p' > $(FORMAL_DIR)/$*/depth
	@echo "formal: $* ($(formal_sby_$*).sby $(formal_task_$*), depth $$(cat $(FORMAL_DIR)/$*/depth))"
	@timeout -k 10 900 $(SBY) -f -d $(FORMAL_DIR)/$*/run $(FORMAL_DIR)/$*/job.sby $(formal_task_$*) \
	  > $(FORMAL_DIR)/$*/sby.log 2>&1; \
	depth=$$(cat $(FORMAL_DIR)/$*/depth); \
	frames=$$(sed -n 's/.*No output asserted in \([0-9]*\) frames.*/\1/p' $(FORMAL_DIR)/$*/sby.log | sort -n | head -1); \
	if [ -z "$$depth" ]; then echo "FAIL formal $*, no depth in its sby file"; exit 1; \
	elif [ -n "$$frames" ] && [ "$$frames" -lt "$$depth" ]; then \
	  echo "FAIL formal $*, bmc3 stopped at $$frames of $$depth frames"; exit 1; \
	elif grep -q 'DONE (PASS' $(FORMAL_DIR)/$*/sby.log; then touch $@; echo "PASS formal $*"; \
	else echo "FAIL formal $*, log in $(FORMAL_DIR)/$*/sby.log"; \
	  grep -E 'summary|DONE|ERROR' $(FORMAL_DIR)/$*/sby.log | tail -8; exit 1; fi
