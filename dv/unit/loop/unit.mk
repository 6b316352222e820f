# =============================================================================
# unit.mk : jcs_loop unit tests
# =============================================================================
LOOP_RTL   := $(RTL_BASE) $(sort $(wildcard rtl/loop/*.sv))
LOOP_SRC   := $(LOOP_RTL) dv/checkers/jcs_loop_chk.sv dv/unit/loop/tb_loop.sv
LOOP_SIM   := $(BUILD)/loop/Vtb_loop
LOOP_REF   := dv/unit/loop/loop_ref.py
LOOP_TESTS := states step clip gain lock carrier guard follow settle delay late latemove limits \
              exits timeline short jump quality ambiguous lag waitprof force dropout

$(LOOP_SIM): $(LOOP_SRC)
	$(call vbuild,$(BUILD)/loop,tb_loop,$(LOOP_SRC))

TESTS += $(addprefix loop_,$(LOOP_TESTS))

# Each test writes its scenario from the reference, then replays it on the RTL
$(addprefix run-loop_,$(LOOP_TESTS)): run-loop_%: $(LOOP_SIM) $(LOOP_REF)
	@scripts/run_test loop_$* bash -c "$(PYTHON) $(LOOP_REF) $* $(BUILD)/loop/$*.scn && \
	  $(LOOP_SIM) +scn=$(BUILD)/loop/$*.scn +verilator+rand+reset+2 +verilator+seed+7"

# Closed loop with the down-converter under sampling drift
DRIFT_SRC   := $(RTL_BASE) $(DDC_RTL) $(sort $(wildcard rtl/loop/*.sv)) dv/checkers/jcs_ddc_chk.sv \
               dv/checkers/jcs_loop_chk.sv dv/unit/loop/tb_drift.sv
DRIFT_SIM   := $(BUILD)/drift/Vtb_drift
DRIFT_TESTS := m1_pos m1_neg m3_pos m3_neg

$(DRIFT_SIM): $(DRIFT_SRC)
	$(call vbuild,$(BUILD)/drift,tb_drift,$(DRIFT_SRC))

TESTS += $(addprefix drift_,$(DRIFT_TESTS))

drift_args = +mode=$(if $(filter m1%,$1),0,2) +guard=1 \
  +ppm=$(if $(filter %neg,$1),-20,20) +symbols=$(if $(filter m1%,$1),48,90) +verilator+seed+5

$(addprefix run-drift_,$(DRIFT_TESTS)): run-drift_%: $(DRIFT_SIM)
	@scripts/run_test drift_$* $(DRIFT_SIM) $(call drift_args,$*)
