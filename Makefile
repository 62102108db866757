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

.PHONY: all lint test test-long elab formal synth pnr mutants clean check-filelist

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
	  slang -q -Werror $$includes $$sources --top $(TOP) $$(for p in $$params; do echo -G $$p; done); \
	done
	@echo "lint: passed"

# ============================================================================
# Tests
# ============================================================================
test:
	$(PYTHON) -m pytest dv/model/tests dv/tests -q -ra -m "not long" $(PYTEST_ARGS)

# Long top-level scenarios (sensitivity, false alarms, full rate, corner cases).
test-long:
	$(PYTHON) -m pytest dv/tests/top -q -ra -m long $(PYTEST_ARGS)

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
	  sby -f --prefix $(BUILD)/formal/$$name $$job; \
	done
	@echo "formal: passed"

# ============================================================================
# Synthesis and layout
# ============================================================================
synth: check-filelist
	@test -d $(FLOW_HOME) || { echo "error: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }
	OVF_DATA_PINS_ONLY=1 $(ORFS) WORK_HOME=$(CURDIR)/$(BUILD)/syn/chip OVF_SIZE=chip synth-report
	$(PYTHON) scripts/synth_summary.py $(BUILD)/syn/chip/reports/asap7/$(TOP)_chip/base

# make pnr lays out each unit alone at the test size, because the whole block
# is past the flow's practical size. PNR_UNITS picks the units, and UNIT_LIST_*
# gives each one its file list.
PNR_UNITS ?= ovf_regs ovf_trigger ovf_peak ovf_ingest ovf_dma \
             ovf_decimator ovf_norm_requant ovf_norm_stats ovf_rfi \
             ovf_mf ovf_cluster ovf_state_mem ovf_dd_engine

UNIT_LIST_ovf_regs         := rtl/regs/regs.f
UNIT_LIST_ovf_ingest       := rtl/ingest/ingest.f
UNIT_LIST_ovf_norm_stats   := rtl/norm/norm.f
UNIT_LIST_ovf_norm_requant := rtl/norm/norm.f
UNIT_LIST_ovf_rfi          := rtl/rfi/rfi.f
UNIT_LIST_ovf_decimator    := rtl/decim/decim.f
UNIT_LIST_ovf_dd_engine    := rtl/engine/engine.f
UNIT_LIST_ovf_state_mem    := rtl/state_mem/state_mem.f
UNIT_LIST_ovf_mf           := rtl/detect/detect.f
UNIT_LIST_ovf_peak         := rtl/detect/detect.f
UNIT_LIST_ovf_cluster      := rtl/detect/detect.f
UNIT_LIST_ovf_trigger      := rtl/output/output.f
UNIT_LIST_ovf_dma          := rtl/output/output.f

PNR_HOME = $(CURDIR)/$(BUILD)/pnr

pnr: $(addprefix pnr-,$(PNR_UNITS))
	@echo "pnr: passed ($(PNR_UNITS))"

pnr-%:
	@test -d $(FLOW_HOME) || { echo "error: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }
	@test -n "$(UNIT_LIST_$*)" || { echo "error: no file list for unit $*"; exit 1; }
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk OVF_TOP=$* \
	  OVF_FILELIST=$(UNIT_LIST_$*) OVF_SIZE=test WORK_HOME=$(PNR_HOME) finish
	$(PYTHON) scripts/check_pnr.py $(PNR_HOME) $*_test

# Synthesis alone, to size a unit before it is laid out
pnr-synth-%:
	@test -n "$(UNIT_LIST_$*)" || { echo "error: no file list for unit $*"; exit 1; }
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk OVF_TOP=$* \
	  OVF_FILELIST=$(UNIT_LIST_$*) OVF_SIZE=test WORK_HOME=$(PNR_HOME) synth

# ============================================================================
# Mutants
# ============================================================================
mutants:
	$(PYTHON) scripts/run_mutants.py

clean:
	rm -rf $(BUILD)
