# Example fragment (commented out): a unit testbench built once, run as fixed-seed tests.
# Include only your own checkers: a bind to a module absent from the build is an error.
# EXAMPLE_SRC := $(RTL_BASE) dv/checkers/jcs_fifo_chk.sv dv/checkers/jcs_example_chk.sv \
#                rtl/example/jcs_example.sv dv/unit/example/tb_example.sv
# $(BUILD)/example/Vtb_example: $(EXAMPLE_SRC)
# 	$(call vbuild,$(BUILD)/example,tb_example,$(EXAMPLE_SRC))
# TESTS += example_basic
# run-example_basic: $(BUILD)/example/Vtb_example
# 	@scripts/run_test example_basic $< +test=basic +verilator+rand+reset+2 +verilator+seed+1
