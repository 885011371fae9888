# ============================================================================
# rules.mk : queue manager unit tests, shipped and small builds
# ============================================================================

QM_RTL     := rtl/lib/jf_or_mux.v rtl/lib/jf_ram_1r1w.v rtl/lib/jf_fifo.v rtl/jf_qm_store.v \
              rtl/jf_qm_free.v rtl/jf_qm_pipe.v rtl/jf_qm_commit.v rtl/jf_qm.v
QM_DV      := dv/sva/jf_qm_chk.sv dv/qm/jf_qm_tb.cpp
QM_DEPS    := $(QM_RTL) $(QM_DV) dv/qm/jf_qm_model.h $(wildcard rtl/include/*.vh)
QM_VFLAGS  := --cc --exe --build --assert -j $(VERILATOR_JOBS) --x-assign unique --x-initial unique \
              +incdir+rtl/include --top-module jf_qm -o Vjf_qm

TESTS += qm_full qm_small qm_stale_order

qm_full_DEPS  := $(BUILD)/qm/full/Vjf_qm
qm_full_CMD   := $(BUILD)/qm/full/Vjf_qm +seeds=1:4 +cycles=1000000
qm_small_DEPS := $(BUILD)/qm/small/Vjf_qm
qm_small_CMD  := $(BUILD)/qm/small/Vjf_qm +seeds=1:20 +cycles=300000

# Stale entries leave in any order, as the tree takes them by key. These seeds
# once found a stale entry whose generation had come round again while the
# enable test counted stale entries instead of tracking each generation.
qm_stale_order_DEPS := $(BUILD)/qm/small/Vjf_qm
qm_stale_order_CMD  := $(BUILD)/qm/small/Vjf_qm +seeds=101:104 +cycles=300000

$(BUILD)/qm/full/Vjf_qm: $(QM_DEPS)
	@mkdir -p $(@D)
	@echo "build $@"
	@$(VERILATOR) $(QM_VFLAGS) -Mdir $(@D) -CFLAGS "-O1 -std=c++17" $(QM_RTL) $(QM_DV) \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

$(BUILD)/qm/small/Vjf_qm: $(QM_DEPS)
	@mkdir -p $(@D)
	@echo "build $@"
	@$(VERILATOR) $(QM_VFLAGS) -Mdir $(@D) +define+$(SMALL_DEFINE) -CFLAGS "-O1 -std=c++17 -D$(SMALL_DEFINE)" \
	  $(QM_RTL) $(QM_DV) > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
