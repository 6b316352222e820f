# =============================================================================
# unit.mk : jcs_csr unit tests
# =============================================================================
CSR_SRC := $(RTL_BASE) $(wildcard rtl/csr/*.sv) dv/checkers/jcs_csr_chk.sv dv/unit/csr/tb_csr.sv
CSR_BIN := $(BUILD)/csr/Vtb_csr
CSR_TESTS := regs commit events tables reset random

# Verilator inlines every testbench task into one coroutine that g++ needs
# minutes to optimize, while the runs themselves take seconds, so the C++ of
# this testbench is compiled without optimization.
CSR_FLAGS := -MAKEFLAGS OPT_FAST=-O0

$(CSR_BIN): $(CSR_SRC)
	$(call vbuild,$(BUILD)/csr,tb_csr,$(CSR_SRC) $(CSR_FLAGS))

TESTS += $(addprefix csr_,$(CSR_TESTS))

$(addprefix run-csr_,$(CSR_TESTS)): run-csr_%: $(CSR_BIN)
	@scripts/run_test csr_$* $(CSR_BIN) +test=$* +seed=7 +verilator+rand+reset+2 +verilator+seed+7
