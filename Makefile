# ============================================================================
# Makefile : lint, elaboration, tests, synthesis and layout
# ============================================================================

SHELL := /bin/bash

BUILD          ?= build
JOBS           ?= 2
VERILATOR_JOBS ?= 2
FLOW_HOME      ?= /opt/orfs/flow
PLATFORM_DIR   ?= $(FLOW_HOME)/platforms/asap7

TOP            := jf_pifo_top
RTL_F_FULL     ?= rtl/jf_pifo.f
RTL_F_SMALL    ?= rtl/jf_pifo_small.f
SMALL_DEFINE   := JF_CFG_SMALL
SHP_TOP        := jf_shp_top
SHP_F_FULL     := rtl/shaper/jf_shp.f
SHP_F_SMALL    := rtl/shaper/jf_shp_small.f
SHP_SMALL_DEF  := JF_SHP_CFG_SMALL
MACRO_DEFINE   := JF_ASAP7_MACROS
LINT_WAIVERS   := rtl/lint_waivers.vlt
KNOWN_FAILURES := dv/known_failures.txt

RTL_SOURCES    := $(wildcard rtl/*.v rtl/*/*.v rtl/include/*.vh rtl/shaper/include/*.vh) \
                  $(RTL_F_FULL) $(RTL_F_SMALL) $(SHP_F_FULL) $(SHP_F_SMALL)
MACRO_MODELS   := $(wildcard rtl/lib/asap7/*.v)
MACRO_NAMES    := $(basename $(notdir $(wildcard rtl/lib/asap7/fake*.v)))
MACRO_LIBS     := $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Slang waivers sit in the Verilator waiver file as "// slang: <option>" lines
SLANG_WAIVERS  := $(shell sed -n 's|^// slang: *||p' $(LINT_WAIVERS) 2>/dev/null)

VERILATOR      ?= verilator
SLANG          ?= slang
YOSYS          ?= yosys
OPENROAD       ?= openroad

# Flags for test builds, see dv/ram/rules.mk for a complete fragment
VERILATOR_TEST_FLAGS := --binary --timing --assert -j $(VERILATOR_JOBS) \
                        --x-assign unique --x-initial unique

.PHONY: all lint elab test synth pnr pnr_check clean help
.DELETE_ON_ERROR:

all: lint elab test

help:
	@echo "make lint    Verilator -Wall and slang on the full, small and macro-tiled builds"
	@echo "make elab    Yosys elaboration, fails on latches, loops, undriven or multiply driven nets"
	@echo "make test    every self-checking test under dv/"
	@echo "make synth   full-size synthesis and timing at the slow corner, SYNTH_BLOCK=main|shaper (long)"
	@echo "make pnr     OpenROAD flow on one unit, PNR_TOP=<unit> PNR_SIZE=small|full (long)"
	@echo "make pnr_check  sign-off checks alone on the layout of a previous make pnr"
	@echo "Fragments under dv/ and formal/ add their own targets, such as make formal"

# ============================================================================
# Lint
# ============================================================================

# Three builds of each block: full size and small with behavioral RAMs (what
# simulation runs), and full size with RAMs tiled onto the ASAP7 macros (what
# synthesis reads). A build without lint_top_<build> uses the main block's top.
LINT_BUILDS := full small full_macro shp_full shp_small shp_full_macro

lint_f_full         := $(RTL_F_FULL)
lint_f_small        := $(RTL_F_SMALL)
lint_f_full_macro   := $(RTL_F_FULL)
lint_def_full       :=
lint_def_small      := $(SMALL_DEFINE)
lint_def_full_macro := $(MACRO_DEFINE)
lint_src_full_macro := $(MACRO_MODELS)

lint_top_shp_full       := $(SHP_TOP)
lint_top_shp_small      := $(SHP_TOP)
lint_top_shp_full_macro := $(SHP_TOP)
lint_f_shp_full         := $(SHP_F_FULL)
lint_f_shp_small        := $(SHP_F_SMALL)
lint_f_shp_full_macro   := $(SHP_F_FULL)
lint_def_shp_small      := $(SHP_SMALL_DEF)
lint_def_shp_full_macro := $(MACRO_DEFINE)
lint_src_shp_full_macro := $(MACRO_MODELS)

lint_top = $(or $(lint_top_$*),$(TOP))

lint: $(foreach b,$(LINT_BUILDS),$(BUILD)/lint/$(b).verilator.ok $(BUILD)/lint/$(b).slang.ok)
	@echo "lint: all builds clean"

$(BUILD)/lint/%.verilator.ok: $(RTL_SOURCES) $(MACRO_MODELS) $(LINT_WAIVERS)
	@mkdir -p $(@D)
	@echo "lint: verilator $*"
	@$(VERILATOR) --lint-only -Wall --top-module $(lint_top) \
	  $(LINT_WAIVERS) $(addprefix +define+,$(lint_def_$*)) -f $(lint_f_$*) $(lint_src_$*) \
	  > $(@D)/$*.verilator.log 2>&1 || { cat $(@D)/$*.verilator.log; exit 1; }
	@touch $@

$(BUILD)/lint/%.slang.ok: $(RTL_SOURCES) $(MACRO_MODELS) $(LINT_WAIVERS)
	@mkdir -p $(@D)
	@echo "lint: slang $*"
	@$(SLANG) --quiet --error-limit 50 -Wextra -Werror $(SLANG_WAIVERS) --top $(lint_top) \
	  $(addprefix -D ,$(lint_def_$*)) -f $(lint_f_$*) $(lint_src_$*) \
	  > $(@D)/$*.slang.log 2>&1 || { cat $(@D)/$*.slang.log; exit 1; }
	@touch $@

# ============================================================================
# Elaboration
# ============================================================================

# The full build is elaborated with its RAMs tiled onto the macros, which are
# read from their liberty files as black boxes, so arrays above 4,096 bits
# never turn into flip-flops here. The small build keeps behavioral RAMs,
# which stay memory cells. Any latch cell fails the run, and check -assert
# fails it on a combinational loop, an undriven or a multiply driven net. The
# log must also show the check pass itself, so a script cut short fails. An
# array above 4,096 bits outside the RAM wrappers fails it too.
ELAB_BUILDS := full small shp_full shp_small

elab_f_full    := $(RTL_F_FULL)
elab_f_small   := $(RTL_F_SMALL)
elab_def_full  := $(MACRO_DEFINE)
elab_def_small := $(SMALL_DEFINE)
elab_lib_full  := $(MACRO_LIBS)

elab_top_shp_full  := $(SHP_TOP)
elab_top_shp_small := $(SHP_TOP)
elab_f_shp_full    := $(SHP_F_FULL)
elab_f_shp_small   := $(SHP_F_SMALL)
elab_def_shp_full  := $(MACRO_DEFINE)
elab_def_shp_small := $(SHP_SMALL_DEF)
elab_lib_shp_full  := $(MACRO_LIBS)

elab_top = $(or $(elab_top_$(1)),$(TOP))

elab_script = \
  $(if $(elab_lib_$(1)),read_liberty -lib $(elab_lib_$(1));) \
  read_slang --top $(call elab_top,$(1)) $(addprefix -D ,$(elab_def_$(1))) -f $(elab_f_$(1)); \
  hierarchy -check -top $(call elab_top,$(1)); \
  proc; \
  flatten; \
  opt_clean; \
  memory_collect; \
  tee -q -o $(BUILD)/elab/$(1).stat stat; \
  tee -q -o $(BUILD)/elab/$(1).latches dump t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; \
  tee -q -o $(BUILD)/elab/$(1).memories dump t:$$mem_v2; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; \
  check -assert

elab: $(foreach b,$(ELAB_BUILDS),$(BUILD)/elab/$(b).ok)
	@echo "elab: all builds clean"

$(BUILD)/elab/%.ok: $(RTL_SOURCES)
	@mkdir -p $(@D)
	@echo "elab: yosys $*"
	@$(YOSYS) -q -l $(@D)/$*.log -p '$(call elab_script,$*)' > /dev/null 2>&1 \
	  || { grep -E -A8 '^ERROR|^Warning|error:' $(@D)/$*.log | head -60; \
	       grep -h 'attribute .src' $(@D)/$*.latches 2>/dev/null | sed 's/^ */latch at /'; exit 1; }
	@grep -q 'Found and reported 0 problems' $(@D)/$*.log \
	  || { echo "elab: $* log has no clean check section"; exit 1; }
	@awk '/attribute .src/ { src = $$3 } \
	  /^ *cell .mem_v2/ { name = $$3; wrapper = (src ~ /jf_ram_1r?1?w\.v/) } \
	  /parameter .WIDTH/ { width = $$3 } \
	  /parameter .SIZE/ && !wrapper && width * $$3 > 4096 { \
	    print "elab: array " name " of " width * $$3 " bits outside the RAM wrappers"; bad = 1 } \
	  END { exit bad }' $(@D)/$*.memories
	@touch $@

# ============================================================================
# Tests
# ============================================================================

# Every dv/<dir>/rules.mk adds test names to TESTS and, for each name T, sets
#   T_DEPS     files the test needs, built by rules in the same fragment
#   T_CMD      one command, run from the repository root, that runs the test
#   T_TIMEOUT  seconds before the run is killed (600 when unset)
# Products go under $(BUILD)/<dir>/. A test passes when T_CMD exits with 0,
# prints a line starting with PASS and none starting with FAIL. A build
# failure, a crash or a time-out fails it. A name listed in
# dv/known_failures.txt (name, then the reason) is run and reported as XFAIL,
# or as XPASS, which fails the run, once it passes. The last line of make test
# counts the results, and the target fails when a test failed or none ran.
TESTS :=
-include $(wildcard dv/*/rules.mk dv/shaper/*/rules.mk formal/rules.mk)

RESULTS := $(BUILD)/results

define test_rule
$(RESULTS)/$(1).result: $$($(1)_DEPS)
	@mkdir -p $(RESULTS)
	@status=0; \
	timeout -k 10 $$(or $$($(1)_TIMEOUT),600) $$($(1)_CMD) > $(RESULTS)/$(1).log 2>&1 || status=$$$$?; \
	if [ $$$$status -eq 0 ] && grep -q '^PASS' $(RESULTS)/$(1).log \
	    && ! grep -q '^FAIL' $(RESULTS)/$(1).log; then \
	  verdict=PASS; else verdict=FAIL; fi; \
	if grep -q '^$(1)[[:space:]]' $(KNOWN_FAILURES) 2>/dev/null; then \
	  if [ $$$$verdict = PASS ]; then verdict=XPASS; else verdict=XFAIL; fi; fi; \
	echo $$$$verdict > $$@; \
	echo "$$$$verdict $(1)"; \
	if [ $$$$verdict = FAIL ] || [ $$$$verdict = XPASS ]; then \
	  echo "  exit status $$$$status, last lines of $(RESULTS)/$(1).log:"; \
	  tail -n 15 $(RESULTS)/$(1).log | sed 's/^/  | /'; fi
endef
$(foreach t,$(TESTS),$(eval $(call test_rule,$(t))))

.PHONY: test-run
test-run: $(foreach t,$(TESTS),$(RESULTS)/$(t).result)

test:
	@rm -rf $(RESULTS)
	@$(MAKE) --no-print-directory -k -j $(JOBS) --output-sync=target test-run || true
	@passed=0; failed=0; xfail=0; \
	for t in $(TESTS); do \
	  if [ -f $(RESULTS)/$$t.result ]; then verdict=$$(cat $(RESULTS)/$$t.result); \
	  elif grep -q "^$$t[[:space:]]" $(KNOWN_FAILURES) 2>/dev/null; then \
	    verdict=XFAIL; echo "XFAIL $$t (no result)"; \
	  else verdict=FAIL; echo "FAIL $$t (no result: the build or the run above failed)"; fi; \
	  case $$verdict in \
	    PASS) passed=$$((passed + 1));; \
	    XFAIL) xfail=$$((xfail + 1));; \
	    *) failed=$$((failed + 1));; \
	  esac; \
	done; \
	[ $$((passed + failed + xfail)) -gt 0 ] || echo "make test: no test ran"; \
	echo "$$xfail known failures run"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$((passed + xfail)) -gt 0 ]

# ============================================================================
# Synthesis and timing, full size
# ============================================================================

# SYNTH_BLOCK: main (jf_pifo_top) or shaper (jf_shp_top). SYNTH_FLATTEN:
# none (every module kept), units, or tree for the main block only, see
# syn/synth.tcl. Both tops have one clk and one rst_n, so one SDC serves both.
SYNTH_BLOCK   ?= main
SYNTH_FLATTEN ?= none

synth_top_main     := $(TOP)
synth_f_main       := $(RTL_F_FULL)
synth_flatten_main := none tree units
synth_dir_main     := synth

synth_top_shaper     := $(SHP_TOP)
synth_f_shaper       := $(SHP_F_FULL)
synth_flatten_shaper := none units
synth_dir_shaper     := synth_shp

SYNTH_TOP := $(synth_top_$(SYNTH_BLOCK))
SYNTH_F   := $(synth_f_$(SYNTH_BLOCK))
SYNTH_SDC := syn/jf_pifo.sdc
SYNTH_DIR := $(BUILD)/$(synth_dir_$(SYNTH_BLOCK))$(if $(filter-out none,$(SYNTH_FLATTEN)),_$(SYNTH_FLATTEN))

# Reports stay in place when the clock is missed, and the target fails
synth: $(SYNTH_DIR)/timing.rpt
	@cat $(SYNTH_DIR)/summary.rpt
	@awk '/^Worst setup slack/ { found = 1; if ($$4 < 0) bad = 1 } \
	  END { exit !(found && !bad) }' $(SYNTH_DIR)/summary.rpt \
	  || { echo "synth: setup violated or no slack reported"; exit 1; }

$(SYNTH_DIR)/$(SYNTH_TOP).v: $(RTL_SOURCES) syn/synth.tcl
	@[ -n "$(SYNTH_TOP)" ] || { echo "synth: SYNTH_BLOCK must be main or shaper"; exit 1; }
	@[ -n "$(filter $(SYNTH_FLATTEN),$(synth_flatten_$(SYNTH_BLOCK)))" ] \
	  || { echo "synth: SYNTH_FLATTEN for $(SYNTH_BLOCK) must be one of: $(synth_flatten_$(SYNTH_BLOCK))"; exit 1; }
	@mkdir -p $(@D)
	@echo "synth: yosys on $(SYNTH_TOP), log in $(SYNTH_DIR)/synth.log"
	@TMPDIR=/tmp TERM=xterm TOP=$(SYNTH_TOP) RTL_F=$(SYNTH_F) DEFINES="$(MACRO_DEFINE)" \
	  FLATTEN=$(SYNTH_FLATTEN) MACRO_LIBS="$(MACRO_LIBS)" FLOW_HOME=$(FLOW_HOME) PLATFORM_DIR=$(PLATFORM_DIR) OUT_DIR=$(SYNTH_DIR) \
	  $(YOSYS) -q -l $(SYNTH_DIR)/synth.log -c syn/synth.tcl > /dev/null 2>&1 \
	  || { grep -E -A8 '^ERROR|error:' $(SYNTH_DIR)/synth.log | head -40; exit 1; }

$(SYNTH_DIR)/timing.rpt: $(SYNTH_DIR)/$(SYNTH_TOP).v syn/sta.tcl $(SYNTH_SDC)
	@echo "synth: OpenSTA in OpenROAD at the slow corner, log in $(SYNTH_DIR)/sta.log"
	@TOP=$(SYNTH_TOP) NETLIST=$(SYNTH_DIR)/$(SYNTH_TOP).v SDC=$(SYNTH_SDC) MACRO_LIBS="$(MACRO_LIBS)" \
	  PLATFORM_DIR=$(PLATFORM_DIR) OUT_DIR=$(SYNTH_DIR) \
	  $(OPENROAD) -no_splash -exit syn/sta.tcl > $(SYNTH_DIR)/sta.log 2>&1 \
	  || { tail -30 $(SYNTH_DIR)/sta.log; exit 1; }

# ============================================================================
# Layout
# ============================================================================

# PNR_SIZE selects the build: small (rtl/jf_pifo_small.f) or full
# (rtl/jf_pifo.f). Both keep arrays above 4,096 bits on the ASAP7 macros.
# Either build is above the 40,000 cells that route in reasonable time and
# memory, so PNR_TOP selects one unit (e.g. make pnr PNR_TOP=jf_tree
# PNR_SIZE=full). Every unit has its own clk and rst_n, so the one SDC fits
# each of them.
PNR_DIR    := $(BUILD)/pnr
PNR_CORES  ?= 2
PNR_TOP    ?= $(TOP)
PNR_SIZE   ?= small
PNR_RTL_F  := $(if $(filter full,$(PNR_SIZE)),$(RTL_F_FULL),$(RTL_F_SMALL))
PNR_VARS   := DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(PNR_DIR)) \
              REPO_DIR=$(CURDIR) RTL_F=$(abspath $(PNR_RTL_F)) NUM_CORES=$(PNR_CORES) \
              PNR_TOP=$(PNR_TOP) PNR_SIZE=$(PNR_SIZE)
PNR_REPORT := $(PNR_DIR)/reports/asap7/$(PNR_TOP)_$(PNR_SIZE)/base/jf_signoff.rpt

# The flow pipes its tools through tee, so the verdict is read from the report
pnr:
	@case "$(PNR_SIZE)" in full|small) ;; \
	  *) echo "pnr: PNR_SIZE must be full or small"; exit 1;; esac
	@mkdir -p $(PNR_DIR)
	@rm -f $(PNR_REPORT)
	$(MAKE) -C $(FLOW_HOME) $(PNR_VARS) finish
	@$(MAKE) --no-print-directory pnr_check

# The checks alone, on the layout a previous make pnr left in PNR_DIR
pnr_check:
	@rm -f $(PNR_REPORT)
	$(MAKE) -C $(FLOW_HOME) $(PNR_VARS) run RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl
	@grep -qx PASS $(PNR_REPORT) || { echo "pnr: sign-off checks failed"; exit 1; }

clean:
	rm -rf $(BUILD)
