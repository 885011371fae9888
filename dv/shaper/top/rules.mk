# ============================================================================
# rules.mk : top-level tests of jf_shp_top against the reference model
# ============================================================================

SHP_TOP_CPP     := dv/shaper/model/jf_shp_model.cpp dv/shaper/top/jf_shp_harness.cpp \
                   dv/shaper/top/jf_shp_tests.cpp dv/shaper/top/jf_shp_tests_corner.cpp
SHP_TOP_HEADERS := dv/shaper/model/jf_shp_model.h dv/shaper/top/jf_shp_harness.h \
                   dv/shaper/pieo/jf_shp_pieo_model.h sw/jf_shaper_regs.h
SHP_TOP_SVA     := $(wildcard dv/sva/shaper/*.sv)
SHP_TOP_DEPS    := $(SHP_TOP_CPP) $(SHP_TOP_HEADERS) $(SHP_TOP_SVA) $(RTL_SOURCES) \
                   $(wildcard rtl/lib/*.v)

SHP_TOP_VFLAGS  := --cc --exe --build --assert -j $(VERILATOR_JOBS) --x-assign unique \
                   --x-initial unique -Wno-fatal -Wno-lint -Wno-style --top-module $(SHP_TOP) \
                   -o Vjf_shp_top \
                   -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/shaper/model -I$(CURDIR)/dv/shaper/top -I$(CURDIR)/sw"

shp_top_files_full  := -f $(SHP_F_FULL)
shp_top_files_small := -f $(SHP_F_SMALL)
shp_top_cdef_full   :=
shp_top_cdef_small  := -CFLAGS -D$(SHP_SMALL_DEF)

$(BUILD)/shaper/top/%/Vjf_shp_top: $(SHP_TOP_DEPS)
	@mkdir -p $(@D)
	@echo "build $@"
	@$(VERILATOR) $(SHP_TOP_VFLAGS) -Mdir $(@D) $(shp_top_cdef_$*) $(shp_top_files_$*) \
	  $(SHP_TOP_SVA) $(abspath $(SHP_TOP_CPP)) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

# ============================================================================
# Test list
# ============================================================================

# Arguments: test, build, seed, time-out in seconds. Memories and registers
# start from values drawn from the seed.
define shp_top_test
TESTS += shp_$(1)_$(2)_s$(3)
SHP_TOP_TESTS += shp_$(1)_$(2)_s$(3)
shp_$(1)_$(2)_s$(3)_DEPS    := $(BUILD)/shaper/top/$(2)/Vjf_shp_top
shp_$(1)_$(2)_s$(3)_CMD     := $(BUILD)/shaper/top/$(2)/Vjf_shp_top +test=$(1) +seed=$(3) \
                               +verilator+rand+reset+2 +verilator+seed+$(3)
shp_$(1)_$(2)_s$(3)_TIMEOUT := $(4)
endef

SHP_TOP_TESTS :=

$(foreach s,1 2 3,$(eval $(call shp_top_test,main_path,small,$(s),300)))
$(eval $(call shp_top_test,main_path,full,1,600))
$(foreach b,small full,$(eval $(call shp_top_test,latency_idle,$(b),1,300)))
$(foreach b,small full,$(eval $(call shp_top_test,lone_queue,$(b),1,300)))

# Directed corner cases (cc) and design review findings (dr), on the small
# build where it reaches the case and on the full build where it needs more
# than 8 entries or depends on the build's flush bound
SHP_CORNER_SMALL := cc_full_head cc_extract_merge cc_equal_ranks cc_elig_in_flight \
                    cc_time_wrap cc_long_eligible cc_reset_bit31 cc_flush_moved \
                    cc_disable_reinsert cc_flush_in_flight cc_enq_last_extract cc_rate_write \
                    cc_reset_traffic dr_s2_rate_lag dr_s3_reinsert_wrap dr_s4_tat_scrub \
                    dr_s5_tat_forward dr_s6_pace_accuracy dr_s7_flush_churn dr_s8_ha_burst \
                    dr_s10_merge dr_s11_scrub_slot dr_s12_empty_flush dr_s13_busy_row \
                    dr_s14_shared_row dr_s15_flush_pattern dr_s16_queue_count dr_s17_starved_row \
                    cc_empty_flush_end dr_s18_empty_extract dr_s19_scrub_phase cc_bad_qsel
SHP_CORNER_FULL  := cc_full_tail cc_full_next_full cc_all_queues dr_s1_pool_pattern \
                    cc_empty_flush_end dr_s18_empty_extract dr_s19_scrub_phase \
                    dr_s20_scrub_no_insert cc_bad_qsel

$(foreach t,$(SHP_CORNER_SMALL),$(eval $(call shp_top_test,$(t),small,1,300)))
$(foreach t,$(SHP_CORNER_FULL),$(eval $(call shp_top_test,$(t),full,1,600)))

# Decision rate with head arrivals and reinserts competing, on several seeds
$(foreach s,1 2 3 4,$(eval $(call shp_top_test,cc_rate_competing,full,$(s),600)))
