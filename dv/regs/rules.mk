# ============================================================================
# rules.mk : register block unit tests, shipped and small builds
# ============================================================================

REGS_RTL     := rtl/jf_regs.v rtl/jf_regs_axil.v rtl/jf_regs_count_table.v rtl/lib/jf_or_mux.v \
                rtl/lib/jf_ram_1r1w.v
REGS_BENCH   := dv/sva/jf_regs_chk.sv dv/regs/jf_regs_tb.cpp
REGS_SOURCES := $(REGS_RTL) $(REGS_BENCH) dv/regs/jf_regs_model.h sw/jf_pifo_regs.h \
                rtl/include/jf_params.vh rtl/include/jf_defs.vh
REGS_FLAGS   := --cc --exe --build --assert -j $(VERILATOR_JOBS) \
                --x-assign unique --x-initial unique +incdir+rtl/include \
                --top-module jf_regs -o Vjf_regs

regs_cflags = -CFLAGS "-O1 -I$(CURDIR)/sw -I$(CURDIR)/dv/regs $(1)"

TESTS += regs_full regs_small_a regs_small_b

regs_full_DEPS       := $(BUILD)/regs/full/Vjf_regs
regs_full_CMD        := $(BUILD)/regs/full/Vjf_regs --seed=1 --episodes=3 --cycles=150000
regs_small_a_DEPS    := $(BUILD)/regs/small/Vjf_regs
regs_small_a_CMD     := $(BUILD)/regs/small/Vjf_regs --seed=2 --episodes=4 --cycles=150000
regs_small_b_DEPS    := $(BUILD)/regs/small/Vjf_regs
regs_small_b_CMD     := $(BUILD)/regs/small/Vjf_regs --seed=3 --episodes=4 --cycles=150000

$(BUILD)/regs/full/Vjf_regs: $(REGS_SOURCES)
	@mkdir -p $(@D)
	@echo "build $@"
	@$(VERILATOR) $(REGS_FLAGS) -Mdir $(@D) $(call regs_cflags,) $(REGS_RTL) $(REGS_BENCH) \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

$(BUILD)/regs/small/Vjf_regs: $(REGS_SOURCES)
	@mkdir -p $(@D)
	@echo "build $@"
	@$(VERILATOR) $(REGS_FLAGS) -Mdir $(@D) +define+$(SMALL_DEFINE) \
	  $(call regs_cflags,-D$(SMALL_DEFINE)) $(REGS_RTL) $(REGS_BENCH) \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
