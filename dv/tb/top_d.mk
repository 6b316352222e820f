# =============================================================================
# top_d.mk : variant D top-level tests
# =============================================================================
TOP_LIST_D := $(wildcard rtl/jcs_d.f)
TOP_RTL_D  := $(if $(TOP_LIST_D),$(shell sed -n 's/^\([^-+#].*\.sv\)$$/\1/p' $(TOP_LIST_D)))
TOP_SIM_D  := $(BUILD)/tb/d/Vtb_top

$(TOP_SIM_D): $(TOP_LIST_D) $(TOP_RTL_D) $(CHECKERS) $(TB_SRC)
	@test -n "$(TOP_LIST_D)" || { echo "top: rtl/jcs_d.f is missing"; exit 1; }
	$(call vbuild,$(BUILD)/tb/d,tb_top,--timescale 1ns/1ps -GBRANCHES=2 -f rtl/jcs_d.f $(CHECKERS) $(TB_SRC))

TESTS += top_d_branch_drop
ifeq ($(TOP_LIST_D),)
KNOWN_FAIL += top_d_branch_drop
endif

# Both branches in use. With one file on both, the combination equals the
# single-branch model. With independent channels and noise, the single-branch
# model is a lower bound for the combined MER.
TOP_D_BOTH := top_d_static_m3g8 top_d_mrc
TESTS      += $(TOP_D_BOTH)
ifeq ($(TOP_LIST_D),)
KNOWN_FAIL += $(TOP_D_BOTH)
endif

run-top_d_static_m3g8: $(TOP_SIM_D)
	@scripts/run_test top_d_static_m3g8 $(TOP_RUN) top_d_static_m3g8 static_m3g8 $< \
	  +adc1=$(BUILD)/tb/top_d_static_m3g8/adc_b0.hex \
	  +out_scale=$(TOP_SCALE) +ddc_delay=$(TOP_DELAY) +min_packets=5 +verilator+seed+11 \
	  -- --scale $(TOP_SCALE) --min-symbols 5 --model-margin 0.5

run-top_d_mrc: $(TOP_SIM_D)
	@scripts/run_test top_d_mrc $(TOP_RUN) top_d_mrc branch_drop $< \
	  +out_scale=$(TOP_SCALE) +ddc_delay=$(TOP_DELAY) +min_packets=8 +verilator+seed+61 \
	  -- --scale $(TOP_SCALE) --min-symbols 8 --model-margin 0.5

run-top_d_branch_drop: $(TOP_SIM_D)
	@scripts/run_test top_d_branch_drop $(TOP_RUN) top_d_branch_drop branch_drop $< \
	  +out_scale=$(TOP_SCALE) +ddc_delay=$(TOP_DELAY) +min_packets=6 +verilator+seed+61 \
	  -- --scale $(TOP_SCALE) --min-symbols 6 --no-mer
