# ============================================================================
# rules.mk : PIFO tree unit tests, full and small builds
# ============================================================================

TREE_SVA        := dv/sva/jf_tree_inv_chk.sv dv/sva/jf_tree_chk.sv
TREE_TB_SOURCES := dv/tree/jf_tree_tb.cpp dv/tree/jf_tree_model.h $(TREE_SVA)
TREE_RTL        := $(wildcard rtl/jf_tree*.v) rtl/lib/jf_or_mux.v rtl/lib/jf_ram_1r1w.v \
                   rtl/lib/jf_ram_1rw.v rtl/include/jf_params.vh rtl/include/jf_defs.vh

# Stream seed, then the seed of the random initial state of every register
# and memory.
TREE_RUN_ARGS   := +seed=1 +verilator+rand+reset+2 +verilator+seed+17

TESTS += tree_full tree_small tree_small4

tree_full_DEPS      := $(BUILD)/tree/full/Vjf_tree
tree_full_CMD       := $(BUILD)/tree/full/Vjf_tree $(TREE_RUN_ARGS)
tree_full_TIMEOUT   := 300
tree_small_DEPS     := $(BUILD)/tree/small/Vjf_tree
tree_small_CMD      := $(BUILD)/tree/small/Vjf_tree $(TREE_RUN_ARGS)
tree_small_TIMEOUT  := 300
tree_small4_DEPS    := $(BUILD)/tree/small4/Vjf_tree
tree_small4_CMD     := $(BUILD)/tree/small4/Vjf_tree $(TREE_RUN_ARGS)
tree_small4_TIMEOUT := 300

tree_def_full       :=
tree_def_small      := $(SMALL_DEFINE)

# Small sizes with a fourth tree level, so two levels sit in RAM
tree_def_small4     := $(SMALL_DEFINE) JF_CFG_SMALL_DEEP

$(BUILD)/tree/%/Vjf_tree: $(TREE_TB_SOURCES) $(TREE_RTL)
	@mkdir -p $(@D)
	@echo "build $@"
	@$(VERILATOR) --cc --exe --build --assert -j $(VERILATOR_JOBS) --x-assign unique --x-initial unique \
	  --top-module jf_tree -Mdir $(@D) -o Vjf_tree +incdir+rtl/include -y rtl -y rtl/lib \
	  $(addprefix +define+,$(tree_def_$*)) rtl/jf_tree.v rtl/jf_tree_ff.v $(TREE_SVA) dv/tree/jf_tree_tb.cpp \
	  -CFLAGS "$(addprefix -D,$(tree_def_$*)) -I$(CURDIR)/dv/tree" \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
