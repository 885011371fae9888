# ============================================================================
# rules.mk : PIEO list unit tests, shipped and small builds
# ============================================================================

PIEO_RTL    := $(filter rtl/lib/% rtl/shaper/jf_shp_pieo%,$(shell cat rtl/shaper/jf_shp.f 2>/dev/null))
PIEO_SVA    := $(wildcard dv/sva/shaper/jf_shp_pieo_chk.sv)
PIEO_TB     := dv/shaper/pieo/jf_shp_pieo_tb.cpp
PIEO_DEPS   := $(PIEO_RTL) $(PIEO_SVA) $(PIEO_TB) dv/shaper/pieo/jf_shp_pieo_model.h \
               $(wildcard rtl/shaper/include/*.vh)
PIEO_VFLAGS := --cc --exe --build --assert -j $(VERILATOR_JOBS) --x-assign unique --x-initial unique \
               +incdir+rtl/shaper/include --top-module jf_shp_pieo -o Vjf_shp_pieo

# Random initial state of every register and memory
PIEO_RUN    := +verilator+rand+reset+2 +verilator+seed+29

TESTS += pieo_small_directed pieo_small_reset pieo_small_time pieo_small_random
TESTS += pieo_full_directed pieo_full_reset pieo_full_time pieo_full_random pieo_full_fill

pieo_small_directed_DEPS    := $(BUILD)/shaper/pieo/small/Vjf_shp_pieo
pieo_small_directed_CMD     := $(BUILD)/shaper/pieo/small/Vjf_shp_pieo $(PIEO_RUN) +test=directed +seed=1
pieo_small_directed_TIMEOUT := 120
pieo_small_reset_DEPS       := $(BUILD)/shaper/pieo/small/Vjf_shp_pieo
pieo_small_reset_CMD        := $(BUILD)/shaper/pieo/small/Vjf_shp_pieo $(PIEO_RUN) +test=reset +seed=1
pieo_small_reset_TIMEOUT    := 120
pieo_small_time_DEPS        := $(BUILD)/shaper/pieo/small/Vjf_shp_pieo
pieo_small_time_CMD         := $(BUILD)/shaper/pieo/small/Vjf_shp_pieo $(PIEO_RUN) +test=time +seed=1
pieo_small_time_TIMEOUT     := 120
pieo_small_random_DEPS      := $(BUILD)/shaper/pieo/small/Vjf_shp_pieo
pieo_small_random_CMD       := $(BUILD)/shaper/pieo/small/Vjf_shp_pieo $(PIEO_RUN) +test=random +seed=1 +seeds=4
pieo_small_random_TIMEOUT   := 120

pieo_full_directed_DEPS     := $(BUILD)/shaper/pieo/full/Vjf_shp_pieo
pieo_full_directed_CMD      := $(BUILD)/shaper/pieo/full/Vjf_shp_pieo $(PIEO_RUN) +test=directed +seed=1
pieo_full_directed_TIMEOUT  := 300
pieo_full_reset_DEPS        := $(BUILD)/shaper/pieo/full/Vjf_shp_pieo
pieo_full_reset_CMD         := $(BUILD)/shaper/pieo/full/Vjf_shp_pieo $(PIEO_RUN) +test=reset +seed=1
pieo_full_reset_TIMEOUT     := 300
pieo_full_time_DEPS         := $(BUILD)/shaper/pieo/full/Vjf_shp_pieo
pieo_full_time_CMD          := $(BUILD)/shaper/pieo/full/Vjf_shp_pieo $(PIEO_RUN) +test=time +seed=1
pieo_full_time_TIMEOUT      := 300
pieo_full_random_DEPS       := $(BUILD)/shaper/pieo/full/Vjf_shp_pieo
pieo_full_random_CMD        := $(BUILD)/shaper/pieo/full/Vjf_shp_pieo $(PIEO_RUN) +test=random +seed=1 +seeds=3
pieo_full_random_TIMEOUT    := 300
pieo_full_fill_DEPS         := $(BUILD)/shaper/pieo/full/Vjf_shp_pieo
pieo_full_fill_CMD          := $(BUILD)/shaper/pieo/full/Vjf_shp_pieo $(PIEO_RUN) +test=fill +seed=1
pieo_full_fill_TIMEOUT      := 300

pieo_def_full  :=
pieo_def_small := $(SHP_SMALL_DEF)

$(BUILD)/shaper/pieo/%/Vjf_shp_pieo: $(PIEO_DEPS)
	@mkdir -p $(@D)
	@echo "build $@"
	@$(VERILATOR) $(PIEO_VFLAGS) -Mdir $(@D) $(addprefix +define+,$(pieo_def_$*)) \
	  -CFLAGS "-O1 -std=c++17 $(addprefix -D,$(pieo_def_$*)) -I$(CURDIR)/dv/shaper/pieo" \
	  $(PIEO_RTL) $(PIEO_SVA) $(PIEO_TB) > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
