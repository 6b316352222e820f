# =============================================================================
# coverage.mk : line, branch and cover-point coverage of the RTL
# =============================================================================
COV_DIR       = $(abspath $(BUILD))/cov
COV_TARGET   := 90
COV_WAIVERS  := dv/coverage_waivers.txt

# Every unit test, and the top-level tests that reach the top-only paths and
# the cover points: stalls longer than a symbol, commits in every state,
# refusals, and the loss and return of each branch in variant D
COV_TOP_TESTS := top_stream top_reset top_refuse top_dr2 top_uc2 top_d_uc2 top_d_rejoin_b0 \
                 top_d_rejoin_b1
COV_TESTS      = $(filter-out top_% model_% drift_%,$(TESTS)) $(COV_TOP_TESTS)

# Checkers of the proved properties and the cover points, added to every unit
# build that does not list them already (a bind to an absent unit is ignored)
COV_EXTRA := dv/checkers/jcs_ddc_farrow_chk.sv dv/checkers/jcs_acq_win_chk.sv \
             dv/checkers/jcs_eq_stream_chk.sv dv/checkers/jcs_loop_act_chk.sv dv/checkers/jcs_pilot_order_chk.sv \
             dv/checkers/jcs_fft_collect_chk.sv \
             dv/checkers/jcs_loop_cover.sv dv/checkers/jcs_csr_cover.sv dv/checkers/jcs_top_cover.sv

# -----------------------------------------------------------------------------
# Simulation build with coverage counters
# -----------------------------------------------------------------------------
# The testbench is built without counters, because Verilator 5.052 refuses a
# counted function in a sensitivity list of dv/tb/jcs_tb_extra.svh.
# Each binary is wrapped by a script that gives every run its own coverage
# file, because several tests run one binary at the same time in one folder.
ifdef COV_RUN
define vbuild
	@mkdir -p $(1)
	@printf '%s\n' '`verilator_config' 'coverage_off -file "*dv/tb/*"' > $(1)/testbench_off.vlt
	@$(VERILATOR) $(subst -j 4,-j 1,$(VSIM_FLAGS)) --coverage-line --coverage-user $(1)/testbench_off.vlt \
	  --top-module $(2) -Mdir $(1) -o V$(2).cov $(3) $(filter-out $(3),$(COV_EXTRA)) > $(1)/build.log 2>&1 \
	  || { tail -40 $(1)/build.log; exit 1; }
	@printf '%s\n' '#!/bin/sh' 'exec $(abspath $(1))/V$(2).cov "$$@" +verilator+coverage+file+$(abspath $(BUILD))/data/$(2)_$$$$_$$(date +%s%N).dat' > $(1)/V$(2)
	@chmod +x $(1)/V$(2)
endef
endif

# -----------------------------------------------------------------------------
# Run, merge and report
# -----------------------------------------------------------------------------
.PHONY: coverage
coverage:
	@rm -rf $(COV_DIR)/data $(COV_DIR)/results && mkdir -p $(COV_DIR)/data
	@$(MAKE) --no-print-directory -k -j$(JOBS) BUILD=$(COV_DIR) COV_RUN=1 \
	  $(addprefix run-,$(COV_TESTS)) || true
	@scripts/summary $(COV_DIR)/results "$(COV_TESTS)" "$(KNOWN_FAIL)" || true
	@verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/data/*.dat
	@verilator_coverage --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat
	@scripts/coverage_report $(COV_DIR)/merged.info $(COV_DIR)/merged.dat $(COV_WAIVERS) $(COV_TARGET) \
	  $(COV_DIR)/uncovered.txt
