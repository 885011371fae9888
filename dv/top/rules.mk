# ============================================================================
# rules.mk : top-level tests of jf_pifo_top against the reference model
# ============================================================================

TOP_CPP     := dv/model/jf_model.cpp dv/model/jf_checker.cpp dv/top/jf_harness.cpp \
               dv/top/jf_tests.cpp dv/top/jf_figures.cpp dv/top/jf_tests_pop_path.cpp \
               dv/top/jf_tests_clamp.cpp
TOP_HEADERS := dv/model/jf_model.h dv/model/jf_checker.h dv/top/jf_harness.h dv/top/jf_test_steps.h
TOP_SVA     := $(wildcard dv/sva/*.sv)
TOP_DEPS    := $(TOP_CPP) $(TOP_HEADERS) $(TOP_SVA) $(RTL_SOURCES) $(wildcard rtl/lib/*.v)

TOP_VFLAGS  := --cc --exe --build --assert -j $(VERILATOR_JOBS) --x-assign unique \
               --x-initial unique -Wno-fatal -Wno-lint -Wno-style --top-module jf_pifo_top \
               -o Vjf_top -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/top"

top_files_full  := -f $(RTL_F_FULL)
top_files_small := -f $(RTL_F_SMALL)
top_cdef_full   :=
top_cdef_small  := -CFLAGS -D$(SMALL_DEFINE)

$(BUILD)/top/%/Vjf_top: $(TOP_DEPS)
	@mkdir -p $(@D)
	@echo "build $@"
	@$(VERILATOR) $(TOP_VFLAGS) -Mdir $(@D) $(top_cdef_$*) $(top_files_$*) $(TOP_SVA) \
	  $(abspath $(TOP_CPP)) > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# ============================================================================
# Test list
# ============================================================================

# Arguments: test, build, seed, time-out in seconds. Memories and registers
# start from values drawn from the seed.
define top_test
TESTS += top_$(1)_$(2)_s$(3)
TOP_TESTS += top_$(1)_$(2)_s$(3)
top_$(1)_$(2)_s$(3)_DEPS    := $(BUILD)/top/$(2)/Vjf_top
top_$(1)_$(2)_s$(3)_CMD     := $(BUILD)/top/$(2)/Vjf_top +test=$(1) +seed=$(3) \
                               +verilator+rand+reset+2 +verilator+seed+$(3)
top_$(1)_$(2)_s$(3)_TIMEOUT := $(4)
endef

TOP_TESTS :=

TOP_SMALL_TESTS := corner_enq_last_pop corner_push_replace corner_key_wrap corner_flush_root \
                   dr03_window_restart dr04_young_skip dr05_store_full_skew dr06_disable_race \
                   dr07_push_then_pop dr08_walker_progress dr12_wfq_idle_return \
                   dr13_free_accounting dr14_reg_under_traffic enq_reject_flow sr1_host_order \
                   sr3_sp_idle_return tr1_window_far_key tr2_window_move_push \
                   tr3_clamp_low_other_bits \
                   sr4_srpt_remaining sr6_sp_disable_reclaim sp_class_change reg_reset_values \
                   reg_read_write \
                   reg_slverr reg_w1c_enable_refused reg_enable_cancel reg_drain_policy reg_counters \
                   reg_drained_response_held \
                   reg_pop_counters \
                   reg_concurrent \
                   reset_first_cycle reset_mid_traffic latency_idle visibility_two_cycles \
                   rate_same_path \
                   pp1_srpt_link_before_pop pp2_enq_beside_other_pop pp3_srpt_same_queue_pops \
                   pp4_srpt_stale_replace pp5_srpt_flush_root pp6_srpt_policy_change \
                   cl1_sp_class_refill cl2_sp_late_link cl3_refill_key_wrap cl4_clamp_counter \
                   rv1_window_lag_global rv2_host_empty_window rv2_host_window_control \
                   rv3_host_burst_backlog rv4_host_refused_beat rv5_host_after_last_pop
TOP_SMALL_RANDOM := rand_host rand_sp rand_wfq rand_edf rand_srpt rand_mix
TOP_FULL_TESTS  := corner_all_queues corner_push_replace_full dr08_walker_progress \
                   dr11_srpt_saturation sr2_wfq_alternate sr5_sp_subtree_rate \
                   sr6_sp_disable_reclaim rate_q4 rate_q64 rate_new_queue rate_lone \
                   rate_same_path latency_idle fidelity_sp fidelity_edf reset_first_cycle \
                   reg_reset_values reg_slverr reg_enable_cancel rate_every_cycle \
                   rate_every_cycle_all rate_lone_every_third rate_new_queue_every_second \
                   visibility_two_cycles pp1_srpt_link_before_pop pp3_srpt_same_queue_pops \
                   cl1_sp_class_refill cl2_sp_late_link cl3_refill_key_wrap cl4_clamp_counter \
                   rv2_host_empty_window rv2_host_window_control rv3_host_burst_backlog \
                   rv4_host_refused_beat rv5_host_after_last_pop

$(foreach t,$(TOP_SMALL_TESTS),$(eval $(call top_test,$(t),small,1,300)))
$(foreach t,$(TOP_SMALL_RANDOM),$(foreach s,1 2 3,$(eval $(call top_test,$(t),small,$(s),300))))
$(foreach t,$(TOP_FULL_TESTS),$(eval $(call top_test,$(t),full,1,600)))
$(eval $(call top_test,rand_full,full,1,600))
$(eval $(call top_test,rand_full,full,2,600))

# ============================================================================
# Figures
# ============================================================================

# Prints the measured figures of the top-level tests after they ran, with the
# largest enqueue-to-dequeue latency over all of them.
TOP_LOGS := $(foreach t,$(TOP_TESTS),$(BUILD)/results/$(t).log)

.PHONY: top-figures
test-run: top-figures
top-figures: $(foreach t,$(TOP_TESTS),$(BUILD)/results/$(t).result)
	@grep -h '^METRIC' $(TOP_LOGS) 2>/dev/null | grep -v '^METRIC latency_max ' | sort -u || true
	@cat $(TOP_LOGS) 2>/dev/null | awk '/^METRIC latency_max / { split($$4, v, "="); \
	  if (v[2] + 0 > worst) worst = v[2] + 0 } END { print "METRIC latency_max all_top_tests cycles=" worst + 0 }'

# ============================================================================
# Long random runs, outside continuous integration
# ============================================================================

TOP_LONG_SEEDS  ?= $(shell seq 4 23)
TOP_LONG_CYCLES ?= 2000000

.PHONY: top-long
top-long: $(BUILD)/top/small/Vjf_top
	@mkdir -p $(BUILD)/top/long
	@failed=0; for t in $(TOP_SMALL_RANDOM); do for s in $(TOP_LONG_SEEDS); do \
	  log=$(BUILD)/top/long/$$t.s$$s.log; \
	  $(BUILD)/top/small/Vjf_top +test=$$t +seed=$$s +cycles=$(TOP_LONG_CYCLES) \
	    +verilator+rand+reset+2 +verilator+seed+$$s > $$log 2>&1; \
	  if [ $$? -eq 0 ] && grep -q '^PASS' $$log && ! grep -q '^FAIL' $$log; then echo "PASS $$t seed $$s"; \
	  else echo "FAIL $$t seed $$s, log in $$log"; failed=$$((failed + 1)); fi; done; done; \
	  [ $$failed -eq 0 ]

# ============================================================================
# EDF fidelity sweep, outside continuous integration
# ============================================================================

# Runs fidelity_edf on workloads generated with other seeds and loads, and
# prints each run and the mean of every figure per load. A run that stops,
# prints no figure or reports an error other than the miss-rate verdict fails.
FIDELITY_SEEDS ?= $(shell seq 1 10)
FIDELITY_LOADS ?= 1.2 1.3 1.43 1.6

.PHONY: fidelity-sweep
fidelity-sweep: $(BUILD)/top/full/Vjf_top
	@mkdir -p $(BUILD)/top/sweep
	@failed=0; for load in $(FIDELITY_LOADS); do for s in $(FIDELITY_SEEDS); do \
	  run=$(BUILD)/top/sweep/load$$load.seed$$s; \
	  python3 dv/top/gen_fidelity.py --seed $$s --load $$load --output $$run.txt; \
	  $(BUILD)/top/full/Vjf_top +test=fidelity_edf +seed=1 +workload=$$run.txt \
	    +verilator+rand+reset+2 +verilator+seed+1 > $$run.log 2>&1; \
	  if ! grep -q '^METRIC edf_deadline_miss' $$run.log || \
	     grep '^ERROR' $$run.log | grep -qv 'EDF miss rate'; then \
	    echo "FAIL load $$load seed $$s, log in $$run.log"; failed=$$((failed + 1)); continue; fi; \
	  awk -v load=$$load -v seed=$$s '/^METRIC edf_deadline_miss/ { \
	      for (i = 3; i <= NF; i++) { split($$i, v, "="); f[v[1]] = v[2] } } \
	    /^METRIC edf_model_variant/ { split($$4, m, "="); split($$5, r, "="); f[m[2]] = r[2] } \
	    END { printf "SWEEP load=%s seed=%s block=%s ideal=%s wire=%s", load, seed, \
	      f["block_percent"], f["ideal_model_percent"], f["wire_percent"]; \
	      for (k in f) if (k ~ /^(step|alone|ticks_)/) printf " %s=%s", k, f[k]; print "" }' $$run.log; \
	  done; done | tee $(BUILD)/top/sweep/summary.txt; \
	  awk '{ split($$2, l, "="); n[l[2]]++; for (i = 4; i <= NF; i++) { split($$i, v, "="); \
	      s[l[2] " " v[1]] += v[2] } } \
	    END { for (k in s) { split(k, p, " "); printf "MEAN load=%s %s=%.2f\n", p[1], p[2], \
	      s[k] / n[p[1]] } }' $(BUILD)/top/sweep/summary.txt | sort; \
	  [ $$failed -eq 0 ] && [ -s $(BUILD)/top/sweep/summary.txt ]
