# =============================================================================
# unit.mk : jcs_csr unit tests
# =============================================================================
CSR_SRC := $(RTL_BASE) $(wildcard rtl/csr/*.sv) dv/checkers/jcs_csr_chk.sv dv/unit/csr/tb_csr.sv
CSR_BIN := $(BUILD)/csr/Vtb_csr
CSR_TESTS := regs commit events tables reset random

$(CSR_BIN): $(CSR_SRC)
	$(call vbuild,$(BUILD)/csr,tb_csr,$(CSR_SRC))

TESTS += $(addprefix csr_,$(CSR_TESTS))

$(addprefix run-csr_,$(CSR_TESTS)): run-csr_%: $(CSR_BIN)
	@scripts/run_test csr_$* $(CSR_BIN) +test=$* +seed=$(words $* x) +verilator+rand+reset+2 +verilator+seed+$(words $* x)
