# ============================================================================
# rules.mk : RAM wrapper tests, behavioral and macro-tiled
# ============================================================================

RAM_SOURCES := dv/ram/jf_ram_tb.sv dv/ram/jf_ram_check.sv rtl/lib/jf_or_mux.v rtl/lib/jf_ram_1r1w.v \
               rtl/lib/jf_ram_1rw.v

TESTS += ram_array ram_macro

ram_array_DEPS := $(BUILD)/ram/array/Vjf_ram_tb
ram_array_CMD  := $(BUILD)/ram/array/Vjf_ram_tb
ram_macro_DEPS := $(BUILD)/ram/macro/Vjf_ram_tb
ram_macro_CMD  := $(BUILD)/ram/macro/Vjf_ram_tb

$(BUILD)/ram/array/Vjf_ram_tb: $(RAM_SOURCES)
	@mkdir -p $(@D)
	@echo "build $@"
	@$(VERILATOR) $(VERILATOR_TEST_FLAGS) --top-module jf_ram_tb -Mdir $(@D) -o Vjf_ram_tb \
	  $(RAM_SOURCES) > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

$(BUILD)/ram/macro/Vjf_ram_tb: $(RAM_SOURCES) $(MACRO_MODELS)
	@mkdir -p $(@D)
	@echo "build $@"
	@$(VERILATOR) $(VERILATOR_TEST_FLAGS) --top-module jf_ram_tb -Mdir $(@D) -o Vjf_ram_tb \
	  +define+$(MACRO_DEFINE) $(RAM_SOURCES) $(MACRO_MODELS) \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
