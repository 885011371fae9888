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

# Longest jobs first, so that the short ones fill in behind them
FORMAL_JOBS := pifo_preload_shape pifo_preload_queues pifo_shape pifo_queues tree_deep_host \
               tree_deep_sp tree_sp tree_host tree_preload_host tree_preload_sp pifo_cover \
               pifo_preload_cover tree_deep_cover_host tree_deep_cover_sp tree_cover_host \
               tree_cover_sp

formal_sby_tree_host             := jf_tree
formal_task_tree_host            := host
formal_sby_tree_sp               := jf_tree
formal_task_tree_sp              := sp
formal_sby_tree_preload_host     := jf_tree_preload
formal_task_tree_preload_host    := host
formal_sby_tree_preload_sp       := jf_tree_preload
formal_task_tree_preload_sp      := sp
formal_sby_tree_cover_host       := jf_tree_cover
formal_task_tree_cover_host      := host
formal_sby_tree_cover_sp         := jf_tree_cover
formal_task_tree_cover_sp        := sp
formal_sby_tree_deep_host        := jf_tree_deep
formal_task_tree_deep_host       := host
formal_sby_tree_deep_sp          := jf_tree_deep
formal_task_tree_deep_sp         := sp
formal_sby_tree_deep_cover_host  := jf_tree_deep_cover
formal_task_tree_deep_cover_host := host
formal_sby_tree_deep_cover_sp    := jf_tree_deep_cover
formal_task_tree_deep_cover_sp   := sp
formal_sby_pifo_shape            := jf_pifo
formal_task_pifo_shape           := shape
formal_sby_pifo_queues           := jf_pifo
formal_task_pifo_queues          := queues
formal_sby_pifo_cover            := jf_pifo_cover
formal_task_pifo_cover           :=
formal_sby_pifo_preload_shape    := jf_pifo_preload
formal_task_pifo_preload_shape   := shape
formal_sby_pifo_preload_queues   := jf_pifo_preload
formal_task_pifo_preload_queues  := queues
formal_sby_pifo_preload_cover    := jf_pifo_preload_cover
formal_task_pifo_preload_cover   :=

SBY ?= sby

.PHONY: formal formal-run

formal-run: $(foreach j,$(FORMAL_JOBS),$(FORMAL_DIR)/$(j).pass)

formal:
	@rm -f $(FORMAL_DIR)/*.pass
	@$(MAKE) --no-print-directory -k -j $(JOBS) formal-run || true
	@passed=0; for j in $(FORMAL_JOBS); do \
	  if [ -f $(FORMAL_DIR)/$$j.pass ]; then passed=$$((passed + 1)); else echo "FAIL formal $$j"; fi; \
	done; \
	echo "formal: $$passed of $(words $(FORMAL_JOBS)) jobs passed"; \
	[ $$passed -eq $(words $(FORMAL_JOBS)) ]

$(FORMAL_DIR)/%.pass: $(FORMAL_SV) $(wildcard formal/*.sby) $(RTL_SOURCES)
	@rm -rf $(FORMAL_DIR)/$* $@
	@mkdir -p $(FORMAL_DIR)/$*
	@printf '%s\n' $(notdir $(FORMAL_RTL)) > $(FORMAL_DIR)/$*/rtl_files.f
	@{ sed '/^\[files\]/,$$d' formal/$(formal_sby_$*).sby; echo '[files]'; \
	   for f in $(abspath $(FORMAL_SV) $(FORMAL_RTL) $(FORMAL_INC) $(FORMAL_DIR)/$*/rtl_files.f); do \
	     echo $$f; done; } > $(FORMAL_DIR)/$*/job.sby
	@echo "formal: $* ($(formal_sby_$*).sby $(formal_task_$*), depth \
	  $$(sed -n -e 's/^depth *//p' -e 's/^$(formal_task_$*): *depth *//p' formal/$(formal_sby_$*).sby))"
	@timeout -k 10 900 $(SBY) -f -d $(FORMAL_DIR)/$*/run $(FORMAL_DIR)/$*/job.sby $(formal_task_$*) \
	  > $(FORMAL_DIR)/$*/sby.log 2>&1; \
	if grep -q 'DONE (PASS' $(FORMAL_DIR)/$*/sby.log; then touch $@; echo "PASS formal $*"; \
	else echo "FAIL formal $*, log in $(FORMAL_DIR)/$*/sby.log"; \
	  grep -E 'summary|DONE|ERROR' $(FORMAL_DIR)/$*/sby.log | tail -8; exit 1; fi
