# =============================================================================
# unit.mk : jcs_ddc unit tests
# =============================================================================
DDC_RTL := rtl/ddc/jcs_ddc_coef_pkg.sv rtl/ddc/jcs_ddc_monitor.sv rtl/ddc/jcs_ddc_nco.sv \
           rtl/ddc/jcs_ddc_mixer.sv rtl/ddc/jcs_ddc_fir.sv rtl/ddc/jcs_ddc_farrow.sv \
           rtl/ddc/jcs_ddc.sv
DDC_SRC := $(RTL_BASE) $(DDC_RTL) dv/checkers/jcs_ddc_chk.sv dv/unit/ddc/tb_ddc.sv
DDC_DIR := $(BUILD)/ddc
DDC_RUN := env PYTHON=$(PYTHON) dv/unit/ddc/run_ddc.sh

$(DDC_DIR)/Vtb_ddc: $(DDC_SRC)
	$(call vbuild,$(DDC_DIR),tb_ddc,$(DDC_SRC))

TESTS += ddc_mask ddc_tone ddc_nco ddc_farrow ddc_reset ddc_monitor

run-ddc_mask: rtl/ddc/jcs_ddc_coef_pkg.sv
	@scripts/run_test ddc_mask $(PYTHON) dv/unit/ddc/ddc_mask.py $<
run-ddc_tone: $(DDC_DIR)/Vtb_ddc
	@scripts/run_test ddc_tone $(DDC_RUN) tone $(DDC_DIR) 1
run-ddc_nco: $(DDC_DIR)/Vtb_ddc
	@scripts/run_test ddc_nco $(DDC_RUN) nco $(DDC_DIR) 2
run-ddc_farrow: $(DDC_DIR)/Vtb_ddc
	@scripts/run_test ddc_farrow $(DDC_RUN) farrow $(DDC_DIR) 3
run-ddc_reset: $(DDC_DIR)/Vtb_ddc
	@scripts/run_test ddc_reset $(DDC_RUN) reset $(DDC_DIR) 4
run-ddc_monitor: $(DDC_DIR)/Vtb_ddc
	@scripts/run_test ddc_monitor $(DDC_RUN) monitor $(DDC_DIR) 5

# Regenerate the coefficient package (not part of the test flow)
.PHONY: ddc-tables
ddc-tables:
	$(PYTHON) rtl/ddc/jcs_ddc_coef_gen.py rtl/ddc/jcs_ddc_coef_pkg.sv
