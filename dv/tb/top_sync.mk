# =============================================================================
# top_sync.mk : acquisition, lock timeline and combining at the top level
# =============================================================================
SYNC_PAIRS    := $(foreach m,1 2 3,$(foreach g,0 1 2 3,m$(m)g$(g)))
D_ACQ_TRIALS  := $(addprefix top_d_acq_,$(SYNC_PAIRS))
D_QUIET_TRIALS := $(addprefix top_d_acq_quiet_,$(SYNC_PAIRS))
CLEAN_TESTS   := top_clean_m1 top_clean_m2 top_clean_m3
SYNC_TESTS    := top_d_quiet_b1 top_echo_m1g32_weak top_d_dr18 $(CLEAN_TESTS)
TESTS         += $(SYNC_TESTS)
ACCEPTANCE    += top_d_acq top_d_acq_quiet

# Failing, each with its line in doc/known_issues.rst
KNOWN_FAIL    += top_d_acq_quiet

.PHONY: top-sync top-d-acq
top-sync:
	@mkdir -p $(BUILD)/results $(BUILD)/logs
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix run-,$(SYNC_TESTS)) || true
	@scripts/summary $(BUILD)/results "$(SYNC_TESTS)" "$(KNOWN_FAIL)"

top-d-acq:
	@mkdir -p $(BUILD)/results $(BUILD)/logs
	@$(MAKE) --no-print-directory -k -j$(JOBS) run-top_d_acq run-top_d_acq_quiet || true
	@scripts/summary $(BUILD)/results "top_d_acq top_d_acq_quiet" ""

# -----------------------------------------------------------------------------
# Branch 1 at noise only while its ADC strobes (mirror of top_d_quiet_b0)
# -----------------------------------------------------------------------------
# check_d.py holds both runs to the use case 1 figures over the 40 symbols from
# the first output symbol, because their scenarios carry judged = 40.
run-top_d_quiet_b1: $(TOP_SIM_D)
	$(call top_d_run,top_d_quiet_b1,d_quiet_b1,+min_packets=40 +end_after_lock=50 +verilator+seed+66,--after-lock 40 --model-margin 0.5 --perfect-margin 1.5 --rms-timing 0.0625)

# -----------------------------------------------------------------------------
# Weak echo at 90% of guard 1/32 in mode 1 at 5 dB (DR-16)
# -----------------------------------------------------------------------------
# The checker holds every locked window inside the ISI-free region of both
# paths, from the first locked symbol on.
run-top_echo_m1g32_weak: $(TOP_SIM)
	@scripts/run_test top_echo_m1g32_weak $(TOP_RUN) top_echo_m1g32_weak echo_m1g32_weak $< \
	  +out_scale=$(TOP_SCALE) +ddc_delay=$(TOP_DELAY) +min_packets=8 +model_margin_db=100 \
	  +end_after_lock=14 +verilator+seed+82 -- --scale $(TOP_SCALE) --min-symbols 8 --no-mer

# -----------------------------------------------------------------------------
# Strong echo on the other branch only (DR-18)
# -----------------------------------------------------------------------------
# The truth of this scenario holds the ISI-free region of the significant
# paths of both branches, so the checker's invariant covers both.
run-top_d_dr18: $(TOP_SIM_D)
	$(call top_d_run,top_d_dr18,d_dr18,+min_packets=8 +end_after_lock=14 +verilator+seed+84,--min-symbols 8 --model-margin 0.5)

# -----------------------------------------------------------------------------
# Clean channel per mode
# -----------------------------------------------------------------------------
# pilot.rst gives the implementation floor as measured figures (about 52 to
# 55 dB) rather than a limit per mode, so the runs hold the model margin of
# the pair tests.
$(addprefix run-,$(CLEAN_TESTS)): run-top_clean_%: $(TOP_SIM)
	@scripts/run_test top_clean_$* $(TOP_RUN) top_clean_$* clean_$* $< \
	  +out_scale=$(TOP_SCALE) +ddc_delay=$(TOP_DELAY) +min_packets=4 +model_margin_db=1.0 \
	  +end_after_lock=8 +verilator+seed+13 -- --scale $(TOP_SCALE) --min-symbols 4 --model-margin 1.0

# -----------------------------------------------------------------------------
# Variant D acquisition set, one trial per pair (make acceptance)
# -----------------------------------------------------------------------------
# Both branches at 5 dB on channels and noise of their own, or one of them at
# noise only (branch 0 on the even pairs, branch 1 on the odd ones).
run-top_d_acq: $(addprefix run-,$(D_ACQ_TRIALS))
	@scripts/run_test top_d_acq $(PYTHON) dv/model/uc3_summary.py $(BUILD) "$(D_ACQ_TRIALS)" top_d_acq

run-top_d_acq_quiet: $(addprefix run-,$(D_QUIET_TRIALS))
	@scripts/run_test top_d_acq_quiet $(PYTHON) dv/model/uc3_summary.py $(BUILD) "$(D_QUIET_TRIALS)" top_d_acq_quiet

$(addprefix run-,$(D_ACQ_TRIALS) $(D_QUIET_TRIALS)): run-top_d_acq_%: $(TOP_SIM_D)
	@scripts/run_test top_d_acq_$* $(TOP_RUN) top_d_acq_$* d_acq_$* $(TOP_SIM_D) \
	  +out_scale=$(TOP_SCALE) +ddc_delay=$(TOP_DELAY) +min_packets=0 +model_margin_db=100 \
	  +end_after_lock=2 +verilator+seed+8 -- --scale $(TOP_SCALE) --no-mer --min-symbols 0 --lock-within 12
