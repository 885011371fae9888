# ============================================================================
# rules.mk : gate-level runs of the small-build netlist
# ============================================================================

# Outside continuous integration, so nothing here is added to TESTS.
# SYNTH_FLATTEN takes the values of make synth, and each netlist has its own
# folder (units maps every unit flattened, as make pnr does).
SYNTH_FLATTEN ?= none
GLS_DIR       := $(BUILD)/gls$(if $(filter-out none,$(SYNTH_FLATTEN)),_$(SYNTH_FLATTEN))
GLS_NETLIST   := $(GLS_DIR)/synth/$(TOP).v
GLS_CELL_DIR  := $(PLATFORM_DIR)/verilog/stdcell
GLS_CELLS     := $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v

# Verilator takes the platform's combinational cells and its own flip-flop
# workaround, with the flip-flops it lacks from dv/gls/jf_gls_cells.v
GLS_VCELLS    := $(foreach f,$(GLS_CELLS),$(if $(findstring _SEQ_,$(notdir $(f))),,$(f))) \
                 $(GLS_CELL_DIR)/dff.v \
                 dv/gls/jf_gls_cells.v
GLS_TESTS     ?= reset_mid_traffic rand_mix
GLS_SEED      ?= 1
GLS_TIMEOUT   ?= 1800
GLS_JOBS      ?= 1
GLS_VERILATOR := $(VERILATOR)
IVERILOG      ?= iverilog
VVP           ?= vvp

# Monitors and checkers that read only ports of the module they bind to
GLS_SVA       := dv/sva/jf_tree_mon.sv dv/sva/jf_qm_mon.sv dv/sva/jf_regs_chk.sv \
                 dv/gls/jf_gls_bind.sv
GLS_BOUND     := u_tree__u_tree_mon u_qm__u_qm_mon u_regs__u_regs_chk
GLS_CPP       := $(wildcard dv/model/*.cpp dv/top/*.cpp)
GLS_HEADERS   := $(wildcard dv/model/*.h dv/top/*.h)

# The generated model of the netlist is several times the size of the RTL's,
# and gcc at -O2 takes more than half an hour on it, so it is built at -O1.
# A bind port tied to a signal that the netlist lacks would otherwise become
# an undriven implicit net without a message, so IMPLICIT is an error.
GLS_VFLAGS    := --cc --exe --build --assert -j $(VERILATOR_JOBS) --output-groups 8 \
                 --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
                 -Wno-SPECIFYIGN -Wwarn-IMPLICIT -Werror-IMPLICIT \
                 --top-module $(TOP) -o Vjf_top +incdir+rtl/include \
                 +define+$(SMALL_DEFINE) -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 \
                 -MAKEFLAGS OPT_GLOBAL=-O1 \
                 -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/top -D$(SMALL_DEFINE)"

.PHONY: gls gls-run gls-netlist gls-tests gls-reset

# Every run starts from no results, while the netlist and builds are kept
# until their sources change
gls:
	@rm -rf $(GLS_DIR)/results
	@$(MAKE) --no-print-directory -k -j $(GLS_JOBS) --output-sync=target gls-run || true
	@passed=0; failed=0; \
	for t in $(GLS_TESTS) reset; do \
	  verdict=$$(cat $(GLS_DIR)/results/$$t.result 2>/dev/null || echo FAIL); \
	  echo "$$verdict gls $$t"; \
	  if [ $$verdict = PASS ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "gls: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

gls-run: gls-tests gls-reset

gls-netlist: $(GLS_NETLIST)

# ============================================================================
# Netlist
# ============================================================================

# The flow of make synth, given the small file list and both defines
$(GLS_NETLIST): $(RTL_SOURCES) syn/synth.tcl
	@mkdir -p $(@D)
	@echo "gls: yosys on the small build, flatten $(SYNTH_FLATTEN), log in $(@D)/synth.log"
	@TMPDIR=/tmp TERM=xterm TOP=$(TOP) RTL_F=$(RTL_F_SMALL) FLATTEN=$(SYNTH_FLATTEN) \
	  DEFINES="$(SMALL_DEFINE) $(MACRO_DEFINE)" MACRO_LIBS="$(MACRO_LIBS)" FLOW_HOME=$(FLOW_HOME) \
	  PLATFORM_DIR=$(PLATFORM_DIR) OUT_DIR=$(@D) \
	  $(YOSYS) -q -l $(@D)/synth.log -c syn/synth.tcl > /dev/null 2>&1 \
	  || { grep -E -A8 '^ERROR|error:' $(@D)/synth.log | head -40; rm -f $@; exit 1; }
	@awk '/^ +[0-9]+ +[0-9.E+]+ +cells$$/ { cells = $$1 } END { print "gls: " cells " cells" }' \
	  $(@D)/cells.rpt

# ============================================================================
# Top-level tests in Verilator
# ============================================================================

# A bind whose module is missing is dropped without a message, so the build
# fails unless every bound instance made it into the model.
$(GLS_DIR)/sim/Vjf_top: $(GLS_NETLIST) $(GLS_VCELLS) $(MACRO_MODELS) $(GLS_SVA) $(GLS_CPP) $(GLS_HEADERS)
	@mkdir -p $(@D)
	@echo "gls: verilator build of the netlist, log in $(@D)/build.log"
	@$(GLS_VERILATOR) $(GLS_VFLAGS) -Mdir $(@D) $(GLS_NETLIST) $(GLS_VCELLS) $(MACRO_MODELS) $(GLS_SVA) \
	  $(abspath $(GLS_CPP)) > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
	@for name in $(GLS_BOUND); do \
	  grep -q "$$name" $(@D)/V$(TOP)__Syms.h \
	    || { echo "gls: $$name is not bound to the netlist"; rm -f $@; exit 1; }; done

define gls_test
$(GLS_DIR)/results/$(1).result: $(GLS_DIR)/sim/Vjf_top
	@mkdir -p $$(@D)
	@echo "gls: $(1) seed $(GLS_SEED) on the netlist"
	@start=$$$$(date +%s); status=0; \
	timeout -k 10 $(GLS_TIMEOUT) $(GLS_DIR)/sim/Vjf_top +test=$(1) +seed=$(GLS_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(GLS_SEED) > $$(@D)/$(1).log 2>&1 || status=$$$$?; \
	if [ $$$$status -eq 0 ] && grep -q '^PASS' $$(@D)/$(1).log \
	    && ! grep -q '^FAIL' $$(@D)/$(1).log; then verdict=PASS; else verdict=FAIL; fi; \
	echo $$$$verdict > $$@; \
	echo "$$$$verdict gls $(1), $$$$(( $$$$(date +%s) - start )) s, log in $$(@D)/$(1).log"; \
	if [ $$$$verdict = FAIL ]; then tail -n 15 $$(@D)/$(1).log | sed 's/^/  | /'; fi
endef
$(foreach t,$(GLS_TESTS),$(eval $(call gls_test,$(t))))

gls-tests: $(foreach t,$(GLS_TESTS),$(GLS_DIR)/results/$(t).result)

# ============================================================================
# Reset from unknown state in Icarus
# ============================================================================

$(GLS_DIR)/reset/jf_gls_reset.vvp: $(GLS_NETLIST) $(GLS_CELLS) $(MACRO_MODELS) dv/gls/jf_gls_reset_tb.v
	@mkdir -p $(@D)
	@echo "gls: icarus build of the netlist, log in $(@D)/build.log"
	@$(IVERILOG) -g2012 -s jf_gls_reset_tb -D$(SMALL_DEFINE) -I rtl/include -o $@ \
	  dv/gls/jf_gls_reset_tb.v $(GLS_NETLIST) $(GLS_CELLS) $(MACRO_MODELS) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

$(GLS_DIR)/results/reset.result: $(GLS_DIR)/reset/jf_gls_reset.vvp
	@mkdir -p $(@D)
	@echo "gls: reset from unknown state in icarus"
	@status=0; timeout -k 10 $(GLS_TIMEOUT) $(VVP) -n $< > $(@D)/reset.log 2>&1 || status=$$?; \
	if [ $$status -eq 0 ] && grep -q '^PASS' $(@D)/reset.log \
	    && ! grep -q '^FAIL' $(@D)/reset.log; then verdict=PASS; else verdict=FAIL; fi; \
	echo $$verdict > $@; \
	grep '^INFO' $(@D)/reset.log | sed 's/^/  /'; \
	echo "$$verdict gls reset, log in $(@D)/reset.log"; \
	if [ $$verdict = FAIL ]; then grep -E '^(ERROR|FAIL)' $(@D)/reset.log | head -20 | sed 's/^/  | /'; fi

gls-reset: $(GLS_DIR)/results/reset.result
