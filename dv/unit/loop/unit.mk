# =============================================================================
# unit.mk : jcs_loop unit tests
# =============================================================================
LOOP_RTL   := $(RTL_BASE) $(sort $(wildcard rtl/loop/*.sv))
LOOP_SRC   := $(LOOP_RTL) dv/checkers/jcs_loop_chk.sv dv/unit/loop/tb_loop.sv
LOOP_SIM   := $(BUILD)/loop/Vtb_loop
LOOP_REF   := dv/unit/loop/loop_ref.py
LOOP_TESTS := states step clip gain lock carrier guard follow settle delay late limits

$(LOOP_SIM): $(LOOP_SRC)
	$(call vbuild,$(BUILD)/loop,tb_loop,$(LOOP_SRC))

TESTS += $(addprefix loop_,$(LOOP_TESTS))

# Each test writes its scenario from the reference, then replays it on the RTL
$(addprefix run-loop_,$(LOOP_TESTS)): run-loop_%: $(LOOP_SIM) $(LOOP_REF)
	@scripts/run_test loop_$* bash -c "$(PYTHON) $(LOOP_REF) $* $(BUILD)/loop/$*.scn && \
	  $(LOOP_SIM) +scn=$(BUILD)/loop/$*.scn +verilator+rand+reset+2 +verilator+seed+7"
