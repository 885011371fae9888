# ============================================================================
# coverage.mk : coverage builds, runs, merge and report
# ============================================================================

COV_DIR      := $(BUILD)/coverage
COV_RUNS     := $(COV_DIR)/runs
COV_FLAGS    := --coverage-line --coverage-user
COV_HOOK     := dv/coverage/jf_cov_dump.sv $(abspath dv/coverage/jf_cov_dump.cpp)
COV_SCRIPT   := dv/coverage/jf_cov_report.py
COV_EXCLUDE  := dv/coverage/exclusions.txt
COV_PLAN     := doc/verification.rst
COV_MINIMUM  := 90
VERILATOR_COVERAGE ?= verilator_coverage

# COV_EXCLUSIONS=files keeps only the exclusions of whole files (the macro
# models) and reports below report_files, beside the full report
COV_EXCLUSIONS ?= all
COV_REPORT   := $(COV_DIR)/report$(if $(filter files,$(COV_EXCLUSIONS)),_files)

# Data file interval in cycles for testbenches that never call final()
COV_PERIOD_qm := 500

# ============================================================================
# Test set
# ============================================================================

# Every small top-level test at seed 1 and the random ones at seeds 1 and 2,
# the full-build tests that fill the RAM levels of the tree, and the unit
# tests that reach code the top level does not.
COV_TOP_SMALL := $(foreach t,$(TOP_SMALL_TESTS),top_$(t)_small_s1) \
                 $(foreach t,$(TOP_SMALL_RANDOM),top_$(t)_small_s1 top_$(t)_small_s2)
COV_TOP_FULL  := top_corner_all_queues_full_s1 top_corner_push_replace_full_full_s1 \
                 top_rate_same_path_full_s1
COV_UNIT      := qm_small regs_small_a rank_small tree_small ram_macro

COV_TESTS     := $(COV_TOP_SMALL) $(COV_TOP_FULL) $(COV_UNIT)

# ============================================================================
# Builds
# ============================================================================

# Each build repeats the command of its own fragment with the coverage flags
# and the data file writer bound to its top module and reset.
cov_hook = $(COV_FLAGS) +define+JF_COVERAGE_TOP=$(1) $(if $(2),+define+JF_COVERAGE_RESET=$(2)) \
           $(COV_HOOK)

define cov_build
	@mkdir -p $(@D)
	@echo "build $@"
	@$(VERILATOR) $(1) > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
endef

$(COV_DIR)/top/%/Vjf_top: $(TOP_DEPS) $(COV_HOOK)
	$(call cov_build,$(TOP_VFLAGS) -Mdir $(@D) $(top_cdef_$*) $(top_files_$*) $(TOP_SVA) \
	  $(call cov_hook,jf_pifo_top,rst_n) $(abspath $(TOP_CPP)))

$(COV_DIR)/qm/small/Vjf_qm: $(QM_DEPS) $(COV_HOOK)
	$(call cov_build,$(QM_VFLAGS) -Mdir $(@D) +define+$(SMALL_DEFINE) \
	  -CFLAGS "-O1 -std=c++17 -D$(SMALL_DEFINE)" $(QM_RTL) $(QM_DV) $(call cov_hook,jf_qm,rst_n))

$(COV_DIR)/tree/%/Vjf_tree: $(TREE_TB_SOURCES) $(TREE_RTL) $(COV_HOOK)
	$(call cov_build,--cc --exe --build --assert -j $(VERILATOR_JOBS) --x-assign unique \
	  --x-initial unique --top-module jf_tree -Mdir $(@D) -o Vjf_tree +incdir+rtl/include \
	  -y rtl -y rtl/lib $(addprefix +define+,$(tree_def_$*)) rtl/jf_tree.v rtl/jf_tree_ff.v $(TREE_SVA) dv/tree/jf_tree_tb.cpp \
	  -CFLAGS "$(addprefix -D,$(tree_def_$*)) -I$(CURDIR)/dv/tree" $(call cov_hook,jf_tree,rst_n))

$(COV_DIR)/regs/small/Vjf_regs: $(REGS_SOURCES) $(COV_HOOK)
	$(call cov_build,$(REGS_FLAGS) -Mdir $(@D) +define+$(SMALL_DEFINE) \
	  $(call regs_cflags,-D$(SMALL_DEFINE)) $(REGS_RTL) $(REGS_BENCH) $(call cov_hook,jf_regs,rst_n))

$(COV_DIR)/rank/small/Vjf_rank_tb: $(RANK_DEPS) $(COV_HOOK)
	$(call cov_build,$(RANK_VFLAGS) -Mdir $(@D) +define+$(SMALL_DEFINE) -CFLAGS -D$(SMALL_DEFINE) \
	  $(RANK_SOURCES) $(abspath dv/rank/jf_rank_tb.cpp) $(call cov_hook,jf_rank_tb,rst_n))

$(COV_DIR)/ram/macro/Vjf_ram_tb: $(RAM_SOURCES) $(MACRO_MODELS) $(COV_HOOK)
	$(call cov_build,$(VERILATOR_TEST_FLAGS) --top-module jf_ram_tb -Mdir $(@D) -o Vjf_ram_tb \
	  +define+$(MACRO_DEFINE) $(RAM_SOURCES) $(MACRO_MODELS) $(call cov_hook,jf_ram_tb))

# ============================================================================
# Runs
# ============================================================================

# A run takes the command and seed of its test in make test, with the binary
# moved below $(COV_DIR), and passes as in make test with a data file left.
# The data of a failed run is dropped, and the report then fails unless the
# test is listed in $(KNOWN_FAILURES).
define cov_run
$(COV_RUNS)/$(1).result: $(subst $(BUILD)/,$(COV_DIR)/,$($(1)_DEPS))
	@mkdir -p $(COV_RUNS)
	@rm -f $(COV_RUNS)/$(1).*.dat
	@status=0; \
	JF_COVERAGE_FILE=$(COV_RUNS)/$(1) JF_COVERAGE_PERIOD=$(or $(COV_PERIOD_$(firstword $(subst _, ,$(1)))),0) \
	  timeout -k 10 $(or $($(1)_TIMEOUT),600) $(subst $(BUILD)/,$(COV_DIR)/,$($(1)_CMD)) \
	  > $(COV_RUNS)/$(1).log 2>&1 || status=$$$$?; \
	if [ $$$$status -eq 0 ] && grep -q '^PASS' $(COV_RUNS)/$(1).log \
	    && ! grep -q '^FAIL' $(COV_RUNS)/$(1).log; then verdict=PASS; else verdict=FAIL; fi; \
	if [ $$$$verdict = PASS ] && ! ls $(COV_RUNS)/$(1).*.dat > /dev/null 2>&1; then \
	  echo "coverage: $(1) passed but wrote no data file"; verdict=FAIL; fi; \
	if [ $$$$verdict = FAIL ]; then \
	  rm -f $(COV_RUNS)/$(1).*.dat; \
	  if grep -q '^$(1)[[:space:]]' $(KNOWN_FAILURES) 2>/dev/null; then verdict=XFAIL; fi; fi; \
	echo "$$$$verdict $(1)"; \
	if [ $$$$verdict = FAIL ]; then \
	  echo "  exit status $$$$status, last lines of $(COV_RUNS)/$(1).log:"; \
	  tail -n 15 $(COV_RUNS)/$(1).log | sed 's/^/  | /'; fi; \
	echo $$$$verdict > $$@
endef
$(foreach t,$(COV_TESTS),$(eval $(call cov_run,$(t))))

# ============================================================================
# Merge and report
# ============================================================================

COV_RESULTS := $(foreach t,$(COV_TESTS),$(COV_RUNS)/$(t).result)

.PHONY: coverage-report
coverage-report: $(COV_RESULTS)
	@passed=$$(for t in $(COV_TESTS); do grep -qx PASS $(COV_RUNS)/$$t.result && echo $$t; done); \
	data=$$(for t in $$passed; do ls $(COV_RUNS)/$$t.*.dat; done); \
	logs=$$(for t in $$passed; do echo --log $(COV_RUNS)/$$t.log; done); \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $$data > $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; exit 1; }; \
	status=0; \
	python3 $(COV_SCRIPT) --data $(COV_DIR)/merged.dat --exclude $(COV_EXCLUDE) \
	  --plan $(COV_PLAN) --minimum $(COV_MINIMUM) --work $(COV_REPORT) --exclusions $(COV_EXCLUSIONS) \
	  --tool $(VERILATOR_COVERAGE) $$logs || status=1; \
	failed=$$(grep -lx FAIL $(COV_RESULTS) | xargs -r -n 1 basename | sed 's/\.result$$//'); \
	if [ -n "$$failed" ]; then echo "coverage: failed tests:" $$failed; status=1; fi; \
	exit $$status
