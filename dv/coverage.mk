# =============================================================================
# coverage.mk : line, branch and cover-point coverage of the RTL
# =============================================================================
COV_DIR       = $(abspath $(BUILD))/cov
COV_TARGET   := 90
COV_WAIVERS  := dv/coverage_waivers.txt

# Unit tests: the costliest unit tests were left out one by one, on 7a6f355,
# while the rest still reached every line and branch that all unit tests
# reach together. make test runs all of them.
COV_UNIT_TESTS := acq_branch_loss acq_echo acq_guard_change acq_pattern acq_shift \
                  csr_random csr_regs csr_reset csr_tables ddc_monitor ddc_nco \
                  eq_csi eq_exponent_rise eq_mode3 eq_mrc eq_noise_weight eq_restart eq_verdict \
                  fft_d_drops fft_s_stall \
                  loop_ambiguous loop_delay loop_gain loop_late loop_limits loop_lock loop_quality \
                  loop_states loop_timeline \
                  pilot_d_coherence pilot_d_seeds pilot_s_ioff_sum pilot_s_patterns_high pilot_s_profile

# Top-level tests: lock in every mode and guard, TREADY stalls up to more
# than a symbol, reset and soft restart, refusals, commits of every kind in
# every state, interrupts raised and cleared, a pair change while locked, a
# flush, and the loss and return of each branch in variant D. The cover points
# of the test plan are counted on these runs only.
COV_UC3_TRIALS := $(foreach m,2 3,$(foreach g,0 1 2 3,top_uc3_m$(m)g$(g)_0))
COV_TOP_TESTS := top_stream top_reset top_refuse top_uc2 top_uc3_m1g0_0 top_uc3_m1g2_0 \
                 $(COV_UC3_TRIALS) top_cov_events top_cov_phase top_cov_flush \
                 top_d_uc2 top_d_hold_m1 top_d_rejoin_b0 top_d_rejoin_b1
COV_TESTS      = $(COV_UNIT_TESTS) $(COV_TOP_TESTS)

# Checkers of the proved properties and the cover points, added to every unit
# build that does not list them already (a bind to an absent unit is ignored)
COV_EXTRA := dv/checkers/jcs_ddc_farrow_chk.sv dv/checkers/jcs_acq_win_chk.sv \
             dv/checkers/jcs_eq_stream_chk.sv dv/checkers/jcs_loop_act_chk.sv dv/checkers/jcs_pilot_order_chk.sv \
             dv/checkers/jcs_fft_collect_chk.sv dv/checkers/jcs_fft_account_chk.sv \
             dv/checkers/jcs_loop_cover.sv dv/checkers/jcs_csr_cover.sv dv/checkers/jcs_top_cover.sv

# -----------------------------------------------------------------------------
# Simulation build with coverage counters
# -----------------------------------------------------------------------------
# The testbench is built without counters, because Verilator 5.052 refuses a
# counted function in a sensitivity list of dv/tb/jcs_tb_extra.svh.
# Each binary is wrapped by a script that writes the coverage file of every
# run to a folder of its test (COV_DATA), so that several tests can run one
# binary at the same time and the set can be judged test by test.
ifdef COV_RUN
run-%: export COV_DATA = $(abspath $(BUILD))/data/$(@:run-%=%)

define vbuild
	@mkdir -p $(1)
	@printf '%s\n' '`verilator_config' 'coverage_off -file "*dv/tb/*"' > $(1)/testbench_off.vlt
	@$(VERILATOR) $(VSIM_FLAGS) --coverage-line --coverage-user $(1)/testbench_off.vlt \
	  --top-module $(2) -Mdir $(1) -o V$(2).cov $(3) $(filter-out $(3),$(COV_EXTRA)) > $(1)/build.log 2>&1 \
	  || { tail -40 $(1)/build.log; exit 1; }
	@printf '%s\n' '#!/bin/sh' 'data=$${COV_DATA:-$(abspath $(BUILD))/data/other}' 'mkdir -p "$$data"' \
	  'exec $(abspath $(1))/V$(2).cov "$$@" +verilator+coverage+file+$$data/$(2)_$$$$_$$(date +%s%N).dat' \
	  > $(1)/V$(2)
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
	@verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/data/*/*.dat
	@verilator_coverage --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat
	@verilator_coverage --write $(COV_DIR)/top.dat $(COV_DIR)/data/*/tb_top_*.dat
	@scripts/coverage_report $(COV_DIR)/merged.info $(COV_DIR)/merged.dat $(COV_DIR)/top.dat $(COV_WAIVERS) \
	  $(COV_TARGET) $(COV_DIR)/uncovered.txt
