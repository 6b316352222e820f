# =============================================================================
# unit.mk : jcs_acq unit testbench, variants S and D
# =============================================================================
ACQ_RTL  := $(sort $(wildcard rtl/acq/*.sv))
ACQ_SRC  := $(RTL_BASE) dv/checkers/jcs_fifo_chk.sv dv/checkers/jcs_acq_chk.sv dv/checkers/jcs_acq_pipe_chk.sv \
            dv/checkers/jcs_acq_ring_chk.sv $(ACQ_RTL) dv/unit/acq/tb_acq.sv
ACQ_PY   := dv/unit/acq/acq_test.py dv/unit/acq/acq_ref.py dv/unit/acq/acq_signal.py
ACQ_RUN   = $(PYTHON) dv/unit/acq/acq_test.py
ACQ_JOBS ?= 4

$(BUILD)/acq/s/Vtb_acq: $(ACQ_SRC)
	$(call vbuild,$(BUILD)/acq/s,tb_acq,$(ACQ_SRC) -GBRANCHES=1)

$(BUILD)/acq/d/Vtb_acq: $(ACQ_SRC)
	$(call vbuild,$(BUILD)/acq/d,tb_acq,$(ACQ_SRC) -GBRANCHES=2)

ACQ_S_TESTS := detect cadence guard_change ppm echo shift reset restart spacing_assert pattern pulse_side reacquire frac_corr dropout dropout_edge pause
ACQ_D_TESTS := branch_loss branch_quality dual dropout_d dropout_edge_d pause_d
TESTS += $(addprefix acq_,$(ACQ_S_TESTS) $(ACQ_D_TESTS))

$(addprefix run-acq_,$(ACQ_S_TESTS)): run-acq_%: $(BUILD)/acq/s/Vtb_acq $(ACQ_PY)
	@scripts/run_test acq_$* $(ACQ_RUN) $* --bin $< --work $(BUILD)/acq/$* --jobs $(ACQ_JOBS)

$(addprefix run-acq_,$(ACQ_D_TESTS)): run-acq_%: $(BUILD)/acq/d/Vtb_acq $(ACQ_PY)
	@scripts/run_test acq_$* $(ACQ_RUN) $* --bin $< --work $(BUILD)/acq/$* --jobs $(ACQ_JOBS)

# Branch loss and rejoin through two down-converters, variant D
ACQ_DDC_RTL := rtl/ddc/jcs_ddc_coef_pkg.sv rtl/ddc/jcs_ddc_monitor.sv rtl/ddc/jcs_ddc_nco.sv \
               rtl/ddc/jcs_ddc_mixer.sv rtl/ddc/jcs_ddc_fir.sv rtl/ddc/jcs_ddc_farrow.sv \
               rtl/ddc/jcs_ddc.sv
ACQ_REJOIN_SRC := $(RTL_BASE) $(ACQ_DDC_RTL) dv/checkers/jcs_ddc_chk.sv dv/checkers/jcs_fifo_chk.sv \
                  dv/checkers/jcs_acq_chk.sv dv/checkers/jcs_acq_pipe_chk.sv dv/checkers/jcs_acq_ring_chk.sv \
                  $(ACQ_RTL) dv/unit/acq/tb_rejoin.sv
TESTS += acq_rejoin

$(BUILD)/acq/rejoin/Vtb_rejoin: $(ACQ_REJOIN_SRC)
	$(call vbuild,$(BUILD)/acq/rejoin,tb_rejoin,$(ACQ_REJOIN_SRC))

run-acq_rejoin: $(BUILD)/acq/rejoin/Vtb_rejoin $(ACQ_PY)
	@scripts/run_test acq_rejoin $(ACQ_RUN) rejoin --bin $< --work $(BUILD)/acq/rejoin_run

# Blind detection, six seeds for each of the twelve pairs (outside CI)
.PHONY: acq-sweep
acq-sweep: $(BUILD)/acq/s/Vtb_acq
	@scripts/run_test acq_sweep $(ACQ_RUN) sweep --bin $< --work $(BUILD)/acq/sweep --jobs $(JOBS)

# Variant D, the signal on one branch and noise only on the other (outside CI)
.PHONY: acq-sweep-d
acq-sweep-d: $(BUILD)/acq/d/Vtb_acq
	@scripts/run_test acq_sweep_d $(ACQ_RUN) sweep_dual --bin $< --work $(BUILD)/acq/sweep_d --jobs $(JOBS)
