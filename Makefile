# =============================================================================
# Makefile : lint, test and elaboration of Jocassee-OFDM
# =============================================================================
SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= $(shell nproc)
PYTHON     ?= python3
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
VARIANTS   := s d

RTL_BASE   := rtl/pkg/jcs_pkg.sv $(sort $(wildcard rtl/if/*.sv)) \
              rtl/common/jcs_ram_sp.sv rtl/common/jcs_fifo.sv
CHECKERS   := $(sort $(wildcard dv/checkers/*.sv))

# Verilator simulation build: $(call vbuild,dir,top,sources and flags)
VSIM_FLAGS := --binary --timing --assert -j 4 --x-assign unique --x-initial unique \
              -Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS OPT_FAST=-O2
define vbuild
	@mkdir -p $(1)
	@$(VERILATOR) $(VSIM_FLAGS) --top-module $(2) -Mdir $(1) -o V$(2) $(3) > $(1)/build.log 2>&1 \
	  || { tail -40 $(1)/build.log; exit 1; }
endef

TESTS      :=
ACCEPTANCE :=
KNOWN_FAIL :=

.PHONY: all lint elab test acceptance mutants model clean
all: lint elab test mutants

-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/tb/top.mk
-include dv/tb/top_d.mk
-include dv/tb/top_corner.mk
-include dv/tb/top_sync.mk
-include dv/model/model.mk
-include dv/coverage.mk
-include dv/formal/formal.mk

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	@for v in $(VARIANTS); do \
	  echo "lint: verilator -Wall, variant $$v"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint/*.vlt -f rtl/jcs_$$v.f --top-module jcs_ofdm || exit 1; \
	  echo "lint: slang, variant $$v"; \
	  $(SLANG) -q -f rtl/jcs_$$v.f --top jcs_ofdm || exit 1; \
	done

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)
	@for v in $(VARIANTS); do \
	  echo "elab: yosys read_slang, variant $$v"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab_$$v.log \
	    -p "read_slang -f rtl/jcs_$$v.f --top jcs_ofdm; write_rtlil $(BUILD)/elab_$$v.il; script scripts/elab.ys" \
	    > /dev/null || { tail -30 $(BUILD)/elab_$$v.log; exit 1; }; \
	  scripts/undriven $(BUILD)/elab_$$v.il || exit 1; \
	  echo "elab: variant $$v has no latch, loop, undriven or multiply driven net"; \
	done

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test:
	@rm -rf $(BUILD)/results && mkdir -p $(BUILD)/results $(BUILD)/logs
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix run-,$(TESTS)) || true
	@scripts/summary $(BUILD)/results "$(TESTS)" "$(KNOWN_FAIL)"

# Sweeps, corners and the repeated runs of the other variant, outside CI
acceptance:
	@mkdir -p $(BUILD)/results $(BUILD)/logs
	@cd $(BUILD)/results && rm -f $(ACCEPTANCE)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix run-,$(ACCEPTANCE)) || true
	@scripts/summary $(BUILD)/results "$(ACCEPTANCE)" "$(KNOWN_FAIL)"

# -----------------------------------------------------------------------------
# Mutants of the units listed in dv/mutants/units.txt
# -----------------------------------------------------------------------------
mutants:
	@BUILD=$(BUILD) JOBS=$(JOBS) scripts/run_mutants

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Synthesis and layout (outside CI), VARIANT=s or d
# -----------------------------------------------------------------------------
VARIANT      ?= d
FLOW_CORES   ?= 4
FLOW_WORK     = $(abspath $(BUILD))/flow_$(VARIANT)
FLOW_NETLIST  = $(FLOW_WORK)/results/asap7/jcs_ofdm_$(VARIANT)/base/1_2_yosys.v
FLOW_MAKE     = $(MAKE) -C $(FLOW_WORK) -f $(FLOW_HOME)/Makefile \
                DESIGN_CONFIG=$(CURDIR)/syn/config.mk JCS_ROOT=$(CURDIR) VARIANT=$(VARIANT) \
                WORK_HOME=$(FLOW_WORK) NUM_CORES=$(FLOW_CORES)
FLOW_CHECK    = test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME is not an OpenROAD flow"; exit 1; }

# Macro tiling against the flip-flop RAM, simulated with the macro model
RAM_MAP_SRC := rtl/common/jcs_ram_sp.sv rtl/common/jcs_ram_fakeram.sv syn/fakeram7_2048x39.sv \
               syn/jcs_ram_map_case.sv syn/jcs_ram_map_tb.sv

.PHONY: synth pnr ram-map
ram-map:
	$(call vbuild,$(BUILD)/ram_map,jcs_ram_map_tb,-DJCS_ASAP7_MACROS $(RAM_MAP_SRC))
	@$(BUILD)/ram_map/Vjcs_ram_map_tb | tee $(BUILD)/ram_map/run.log | grep '^TEST'
	@grep -q '^TEST PASSED' $(BUILD)/ram_map/run.log

synth:
	@$(FLOW_CHECK)
	@mkdir -p $(FLOW_WORK)/sta
	TMPDIR=/tmp $(FLOW_MAKE) synth
	NETLIST=$(FLOW_NETLIST) SDC=$(CURDIR)/syn/constraint.sdc OUT=$(FLOW_WORK)/sta \
	  openroad -no_splash -exit syn/top_sta.tcl > $(FLOW_WORK)/sta/top_sta.log 2>&1 \
	  || { tail -20 $(FLOW_WORK)/sta/top_sta.log; exit 1; }
	@scripts/synth_summary $(FLOW_WORK)/sta/top_sta.log | tee $(FLOW_WORK)/sta/summary.txt; \
	  exit $${PIPESTATUS[0]}

pnr:
	@$(FLOW_CHECK)
	@mkdir -p $(FLOW_WORK)
	TMPDIR=/tmp $(FLOW_MAKE)
