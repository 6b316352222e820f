# =============================================================================
# top_corner.mk : top-level corner cases of synchronization
# =============================================================================
CORNER_RUN  = scripts/run_test $(1) $(TOP_RUN) $(1) $(2) $(TOP_SIM) \
              +out_scale=$(TOP_SCALE) +ddc_delay=$(TOP_DELAY) +sync_trace

C_SWEEP     := $(foreach d,300 600 900,top_c_sweep_$(d))
C_EVENTS    := $(foreach e,jump loss,$(foreach s,freq track,top_c_events_$(e)_$(s)))
C_TESTS     := top_c_echo_appear $(C_SWEEP) top_c_step_m1_pos top_c_step_m1_neg \
               top_c_quarter_late top_c_quarter_early top_c_gchange_pos top_c_gchange_neg \
               $(C_EVENTS) top_c_seeds_m1 top_c_seeds_m2 top_c_pullin_pos top_c_pullin_neg \
               top_c_drift top_c_drift_steps
ACCEPTANCE  += $(C_TESTS)

.PHONY: top-c-corners
top-c-corners:
	@mkdir -p $(BUILD)/results $(BUILD)/logs
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix run-,$(C_TESTS)) || true
	@scripts/summary $(BUILD)/results "$(C_TESTS)" "$(KNOWN_FAIL)"

# -----------------------------------------------------------------------------
# Echo appearing while locked
# -----------------------------------------------------------------------------
# The echo comes at transmitted symbol 18. Guard centering moves r by about
# 100 samples at the tracking gain of 1/16, so the window needs about 22
# symbols to enter the new ISI-free region. The invariant is exempt for 28.
run-top_c_echo_appear: $(TOP_SIM)
	@$(call CORNER_RUN,top_c_echo_appear,c_echo_appear) \
	  +min_packets=20 +model_margin_db=100 +isi_exempt_from=18 +isi_exempt_count=28 \
	  +verilator+seed+301 \
	  -- --scale $(TOP_SCALE) --mer-from 46 --min-symbols 20 --model-margin 0.5 --no-loss

# -----------------------------------------------------------------------------
# Echo-delay sweep in mode 3
# -----------------------------------------------------------------------------
$(addprefix run-,$(C_SWEEP)): run-top_c_sweep_%: $(TOP_SIM)
	@$(call CORNER_RUN,top_c_sweep_$*,c_sweep_$*) \
	  +min_packets=16 +verilator+seed+310 \
	  -- --scale $(TOP_SCALE) --after-lock 16 --model-margin 0.5 --rms-timing 0.0625

# -----------------------------------------------------------------------------
# Step of 90% of the timing range, mode 1 guard 1/32
# -----------------------------------------------------------------------------
run-top_c_step_m1_pos run-top_c_step_m1_neg: run-top_c_step_m1_%: $(TOP_SIM)
	@$(call CORNER_RUN,top_c_step_m1_$*,c_step_m1_$*) \
	  +min_packets=10 +model_margin_db=100 +isi_exempt_from=24 +isi_exempt_count=10 \
	  +verilator+seed+321 \
	  -- --scale $(TOP_SCALE) --no-mer --step-symbol 24 \
	  --step $(if $(filter pos,$*),76.8,-76.8)

# -----------------------------------------------------------------------------
# Guard 1/4 in mode 3, echo 1600 after or 1131 before the strongest path
# -----------------------------------------------------------------------------
# The linear grid interpolation cannot follow a 1600-sample spread, so the
# MER is printed and not judged. The checker holds the ISI-free invariant.
run-top_c_quarter_late run-top_c_quarter_early: run-top_c_quarter_%: $(TOP_SIM)
	@$(call CORNER_RUN,top_c_quarter_$*,c_quarter_$*) \
	  +min_packets=6 +model_margin_db=100 +verilator+seed+331 \
	  -- --scale $(TOP_SCALE) --no-mer --min-symbols 6

# -----------------------------------------------------------------------------
# Acquisition and guard change at +20 and -20 ppm
# -----------------------------------------------------------------------------
run-top_c_gchange_pos run-top_c_gchange_neg: run-top_c_gchange_%: $(TOP_SIM)
	@$(call CORNER_RUN,top_c_gchange_$*,c_gchange_$*) \
	  +min_packets=4 +model_margin_db=100 +isi_exempt_from=18 +isi_exempt_count=100 \
	  +verilator+seed+341 \
	  -- --scale $(TOP_SCALE) --no-mer --lock-within 12 --relock-within 16 --via-search

# -----------------------------------------------------------------------------
# Guard change or signal loss in FREQ or TRACK
# -----------------------------------------------------------------------------
# Each loss lasts two symbols longer than the time-out of its state (4 and 16
# windows) and carries noise at the signal's RMS. The jump moves the ADC file
# to the guard change, so the truth no longer matches the strobe count and the
# ISI-free invariant is left out.
C_STATE_freq := 1
C_STATE_track := 3
C_LOSS_freq  := 110592
C_LOSS_track := 331776

$(addprefix run-,$(C_EVENTS)): run-top_c_events_%: $(TOP_SIM)
	@$(call CORNER_RUN,top_c_events_$*,c_events_$(word 1,$(subst _, ,$*))) \
	  +min_packets=1 +model_margin_db=100 +isi_exempt_from=0 +isi_exempt_count=1000 \
	  +verilator+seed+351 +event=$(word 1,$(subst _, ,$*)) \
	  +event_state=$(C_STATE_$(word 2,$(subst _, ,$*))) \
	  +loss_samples=$(C_LOSS_$(word 2,$(subst _, ,$*))) +loss_noise=514 \
	  -- --scale $(TOP_SCALE) --no-mer --relock-within 16 --via-search

# -----------------------------------------------------------------------------
# Blind acquisition of modes 1 and 2 with three different seed sets
# -----------------------------------------------------------------------------
run-top_c_seeds_m1 run-top_c_seeds_m2: run-top_c_seeds_%: $(TOP_SIM)
	@$(call CORNER_RUN,top_c_seeds_$*,c_seeds_$*) \
	  +min_packets=8 +verilator+seed+361 \
	  -- --scale $(TOP_SCALE) --min-symbols 8 --lock-within 12 --model-margin 0.5

# -----------------------------------------------------------------------------
# MER against the perfect receiver after a pull-in and after a long drift
# -----------------------------------------------------------------------------
run-top_c_pullin_pos run-top_c_pullin_neg: run-top_c_pullin_%: $(TOP_SIM)
	@$(call CORNER_RUN,top_c_pullin_$*,c_pullin_$*) \
	  +min_packets=20 +model_margin_db=100 +isi_exempt_from=20 +isi_exempt_count=10 \
	  +verilator+seed+371 \
	  -- --scale $(TOP_SCALE) --mer-from 30 --model-margin 0.5 --perfect-margin 1.5

run-top_c_drift: $(TOP_SIM)
	@$(call CORNER_RUN,top_c_drift,c_drift) \
	  +min_packets=400 +model_margin_db=100 +verilator+seed+381 \
	  -- --scale $(TOP_SCALE) --mer-from 460 --model-margin 0.5 --perfect-margin 1.5 \
	  --moved 20

# The same drift with the Farrow rate held at zero, so that phase steps carry
# it and the accumulated correction A grows by about 20 samples.
run-top_c_drift_steps: $(TOP_SIM)
	@$(call CORNER_RUN,top_c_drift_steps,c_drift_steps) \
	  +min_packets=400 +model_margin_db=100 +no_rate +verilator+seed+382 \
	  -- --scale $(TOP_SCALE) --mer-from 460 --model-margin 0.5 --perfect-margin 1.5 \
	  --moved 20
