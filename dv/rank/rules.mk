# ============================================================================
# rules.mk : rank engine and key clamp tests, full and small builds
# ============================================================================

RANK_SOURCES := dv/rank/jf_rank_tb.sv dv/sva/jf_rank_chk.sv rtl/jf_rank.v rtl/jf_rank_window.v \
                rtl/jf_rank_clamp.v rtl/lib/jf_or_mux.v rtl/lib/jf_ram_1r1w.v
RANK_DEPS    := $(RANK_SOURCES) dv/rank/jf_rank_tb.cpp $(wildcard rtl/include/*.vh)

RANK_VFLAGS  := --cc --exe --build --assert -j $(VERILATOR_JOBS) --x-assign unique \
                --x-initial unique -Irtl/include --top-module jf_rank_tb -o Vjf_rank_tb

TESTS += rank_full rank_small

rank_full_DEPS  := $(BUILD)/rank/full/Vjf_rank_tb
rank_full_CMD   := $(BUILD)/rank/full/Vjf_rank_tb +seed=1 +phases=24
rank_small_DEPS := $(BUILD)/rank/small/Vjf_rank_tb
rank_small_CMD  := $(BUILD)/rank/small/Vjf_rank_tb +seed=2 +phases=24

$(BUILD)/rank/full/Vjf_rank_tb: $(RANK_DEPS)
	@mkdir -p $(@D)
	@echo "build $@"
	@$(VERILATOR) $(RANK_VFLAGS) -Mdir $(@D) $(RANK_SOURCES) $(abspath dv/rank/jf_rank_tb.cpp) \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

$(BUILD)/rank/small/Vjf_rank_tb: $(RANK_DEPS)
	@mkdir -p $(@D)
	@echo "build $@"
	@$(VERILATOR) $(RANK_VFLAGS) -Mdir $(@D) +define+$(SMALL_DEFINE) -CFLAGS -D$(SMALL_DEFINE) \
	  $(RANK_SOURCES) $(abspath dv/rank/jf_rank_tb.cpp) \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

RECLAIM_SOURCES := dv/rank/jf_reclaim_tb.sv dv/sva/jf_reclaim_chk.sv dv/sva/jf_reclaim_fifo_chk.sv \
                   rtl/jf_reclaim.v rtl/jf_reclaim_fifo.v rtl/lib/jf_fifo.v rtl/lib/jf_or_mux.v \
                   rtl/lib/jf_ram_1r1w.v
RECLAIM_DEPS    := $(RECLAIM_SOURCES) $(wildcard rtl/include/*.vh)

TESTS += reclaim_full reclaim_small

reclaim_full_DEPS  := $(BUILD)/rank/reclaim_full/Vjf_reclaim_tb
reclaim_full_CMD   := $(BUILD)/rank/reclaim_full/Vjf_reclaim_tb +seed=1
reclaim_small_DEPS := $(BUILD)/rank/reclaim_small/Vjf_reclaim_tb
reclaim_small_CMD  := $(BUILD)/rank/reclaim_small/Vjf_reclaim_tb +seed=2

$(BUILD)/rank/reclaim_full/Vjf_reclaim_tb: $(RECLAIM_DEPS)
	@mkdir -p $(@D)
	@echo "build $@"
	@$(VERILATOR) $(VERILATOR_TEST_FLAGS) -Irtl/include --top-module jf_reclaim_tb -Mdir $(@D) \
	  -o Vjf_reclaim_tb $(RECLAIM_SOURCES) > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

$(BUILD)/rank/reclaim_small/Vjf_reclaim_tb: $(RECLAIM_DEPS)
	@mkdir -p $(@D)
	@echo "build $@"
	@$(VERILATOR) $(VERILATOR_TEST_FLAGS) -Irtl/include --top-module jf_reclaim_tb -Mdir $(@D) \
	  -o Vjf_reclaim_tb +define+$(SMALL_DEFINE) $(RECLAIM_SOURCES) \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
