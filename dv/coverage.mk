# =============================================================================
# coverage.mk : line, branch and cover-point coverage of the RTL
# =============================================================================
COV_DIR       = $(abspath $(BUILD))/cov
COV_TARGET   := 90
COV_WAIVERS  := dv/coverage_waivers.txt

# Every unit test, and a few top-level tests that reach the top-only paths
COV_TOP_TESTS := top_static_m3g8 top_reset top_echo_m1g32 top_d_branch_drop top_uc2
COV_TESTS      = $(filter-out top_% model_%,$(TESTS)) $(COV_TOP_TESTS)

# -----------------------------------------------------------------------------
# Simulation build with coverage counters
# -----------------------------------------------------------------------------
# Each binary is wrapped by a script that gives every run its own coverage
# file, because several tests run one binary at the same time in one folder.
ifdef COV_RUN
define vbuild
	@mkdir -p $(1)
	@$(VERILATOR) $(subst -j 4,-j 1,$(VSIM_FLAGS)) --coverage-line --coverage-user \
	  --top-module $(2) -Mdir $(1) -o V$(2).cov $(3) > $(1)/build.log 2>&1 \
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
