# ----------------------------------------------------------------------------
# Makefile: lint, tests, elaboration, formal, synthesis and mutants
# ----------------------------------------------------------------------------
SHELL        := /bin/bash
.SHELLFLAGS  := -eu -o pipefail -c

PYTHON       ?= python3
TOP          ?= ovf_top
FILELIST     ?= rtl/ovf_top.f
BUILD        := build
FLOW_HOME    ?= /opt/orfs/flow
PYTEST_ARGS  ?=

CHIP_PARAMS  := N_BEAM=4 N_CHAN=1024 N_DM=1024 STREAM_WORDS=331776
TEST_PARAMS  := N_BEAM=4 N_CHAN=64 N_DM=128 STREAM_WORDS=6144

export TMPDIR := /tmp

ORFS = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk OVF_TOP=$(TOP) OVF_FILELIST=$(FILELIST)

.PHONY: all lint test elab formal synth pnr mutants clean check-filelist

all: lint test elab

# ============================================================================
# Lint
# ============================================================================
check-filelist:
	@test -f $(FILELIST) || { echo "error: $(FILELIST) is missing"; exit 1; }
	@$(PYTHON) scripts/filelist.py $(FILELIST) > /dev/null

# The unit lists repeat the shared wrappers, so the sources are expanded and
# deduplicated by scripts/filelist.py instead of passing the lists with -f.
lint: check-filelist
	$(PYTHON) scripts/gen_rsqrt_table.py --check
	@sources="$$($(PYTHON) scripts/filelist.py $(FILELIST))"; \
	includes="$$($(PYTHON) scripts/filelist.py --includes $(FILELIST) | sed 's/\([^ ]*\)/-I\1/g')"; \
	for size in chip test; do \
	  if [ $$size = chip ]; then params="$(CHIP_PARAMS)"; else params="$(TEST_PARAMS)"; fi; \
	  echo "== verilator -Wall, $$size size"; \
	  verilator --lint-only -Wall rtl/lint_waivers.vlt $$includes $$sources --top-module $(TOP) \
	    $$(for p in $$params; do echo -G$$p; done); \
	  echo "== slang, $$size size"; \
	  slang -q $$includes $$sources --top $(TOP) $$(for p in $$params; do echo -G $$p; done); \
	done
	@echo "lint: passed"

# ============================================================================
# Tests
# ============================================================================
test:
	$(PYTHON) -m pytest dv/model/tests dv/tests -q -ra $(PYTEST_ARGS)

# ============================================================================
# Elaboration
# ============================================================================
elab: check-filelist
	@mkdir -p $(BUILD)/elab
	@rm -f $(BUILD)/elab/elab.rpt
	ELAB_TOP=$(TOP) ELAB_FILELIST=$(FILELIST) ELAB_PARAMS="$(TEST_PARAMS)" \
	  ELAB_REPORT=$(BUILD)/elab/elab.rpt \
	  yosys -q -l $(BUILD)/elab/yosys.log -c scripts/elab.tcl
	$(PYTHON) scripts/check_elab.py $(BUILD)/elab/elab.rpt

# ============================================================================
# Formal
# ============================================================================
formal:
	@ls dv/formal/*.sby > /dev/null 2>&1 || { echo "error: no .sby files in dv/formal"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@for job in dv/formal/*.sby; do \
	  name=$$(basename $$job .sby); \
	  echo "== sby $$name"; \
	  sby -f -d $(BUILD)/formal/$$name $$job; \
	done
	@echo "formal: passed"

# ============================================================================
# Synthesis and layout
# ============================================================================
synth: check-filelist
	@test -d $(FLOW_HOME) || { echo "error: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }
	OVF_DATA_PINS_ONLY=1 $(ORFS) WORK_HOME=$(CURDIR)/$(BUILD)/syn/chip OVF_SIZE=chip synth-report
	$(PYTHON) scripts/synth_summary.py $(BUILD)/syn/chip/reports/asap7/$(TOP)_chip/base

pnr: check-filelist
	@test -d $(FLOW_HOME) || { echo "error: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }
	$(ORFS) WORK_HOME=$(CURDIR)/$(BUILD)/syn/test OVF_SIZE=test finish
	@grep -A3 "report_worst_slack\|report_tns\|report_wns" \
	  $(BUILD)/syn/test/reports/asap7/$(TOP)_test/base/6_finish.rpt || true

# ============================================================================
# Mutants
# ============================================================================
mutants:
	$(PYTHON) scripts/run_mutants.py

clean:
	rm -rf $(BUILD)
