# ----------------------------------------------------------------------------
# Makefile: lint, tests, coverage, formal, layout and mutants
# ----------------------------------------------------------------------------
SHELL        := /bin/bash
.SHELLFLAGS  := -eu -o pipefail -c

PYTHON       ?= python3
TOP          ?= ovf_top
FILELIST     ?= rtl/ovf_top.f
BUILD        := build
FLOW_HOME    ?=
PYTEST_ARGS  ?=

CHIP_PARAMS  := N_BEAM=4 N_CHAN=1024 N_DM=1024 STREAM_WORDS=331776
TEST_PARAMS  := N_BEAM=4 N_CHAN=64 N_DM=128 STREAM_WORDS=6144

export TMPDIR := /tmp

ORFS = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk OVF_TOP=$(TOP) OVF_FILELIST=$(FILELIST)

.PHONY: all lint test test-long elab coverage formal synth pnr pnr-order power gls mutants clean check-filelist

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
# pytest-xdist runs the entries on TEST_JOBS workers. The top-level entries
# stay together on one worker (dv/tests/conftest.py), which runs OVF_TOP_JOBS
# scenarios at a time from their single build. Four workers peak under 4 GB.
TEST_JOBS ?= 4

# make test builds every simulator with line, branch and cover point coverage
# and leaves one data file a run in COVERAGE_DATA. The file tests.status holds
# pytest's exit status, or "running" until pytest returns, so that make
# coverage can tell finished, failed and interrupted runs apart.
COVERAGE_HOME = $(or $(OVF_BUILD_ROOT),$(CURDIR)/$(BUILD))/coverage
COVERAGE_DATA = $(COVERAGE_HOME)/data
COVERAGE_ARGS ?=

test:
	rm -rf $(COVERAGE_DATA) $(COVERAGE_HOME)/tests.status
	mkdir -p $(COVERAGE_DATA)
	echo running > $(COVERAGE_HOME)/tests.status
	status=0; OVF_COVERAGE_DATA=$(COVERAGE_DATA) \
	  $(PYTHON) -m pytest dv/model/tests dv/tests -q -ra -m "not long" \
	  -n $(TEST_JOBS) --dist loadgroup $(PYTEST_ARGS) || status=$$?; \
	echo $$status > $(COVERAGE_HOME)/tests.status; \
	exit $$status

# Detection-target scenarios (sensitivity grid, false alarms), outside the CI budget
test-long:
	$(PYTHON) -m pytest dv/tests/top -q -ra -m long $(PYTEST_ARGS)

# Merges and checks the data of the last make test, and runs make test first
# only when no run has left data.
coverage:
	@if [ ! -f $(COVERAGE_HOME)/tests.status ]; then \
	  echo "coverage: no data from make test in $(COVERAGE_HOME), running make test first"; \
	  $(MAKE) test || true; \
	fi
	$(PYTHON) scripts/run_coverage.py --home $(COVERAGE_HOME) $(COVERAGE_ARGS)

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
# Each job runs as one sby call, FORMAL_JOBS jobs at a time, and sby runs the
# tasks of a job two at a time. Tasks of one job share sby's status database,
# so they must not be started as separate calls. A task passes only when its
# status file reads PASS, so a failed, undecided, timed-out or missing proof
# fails the target.
FORMAL_JOBS    ?= 3
FORMAL_TIMEOUT ?= 900
FORMAL_DIR     := $(BUILD)/formal/sby

formal:
	@ls dv/formal/*.sby > /dev/null 2>&1 || { echo "error: no .sby files in dv/formal"; exit 1; }
	@command -v sby > /dev/null || { echo "error: sby is not installed"; exit 1; }
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)
	@for job in dv/formal/*.sby; do \
	  name=$$(basename $$job .sby); \
	  tasks=$$(sby --dumptasks $$job) || exit 1; \
	  if [ -z "$$tasks" ]; then echo "$$job $$name"; \
	  else for task in $$tasks; do echo "$$job $$name $$task"; done; fi; \
	done > $(FORMAL_DIR)/runs.txt
	@ls dv/formal/*.sby | xargs -P $(FORMAL_JOBS) -n 1 sh -c 'name=$$(basename "$$1" .sby); \
	  echo "== sby $$name"; timeout $(FORMAL_TIMEOUT) sby -f -j 2 --prefix "$$0/$$name" "$$1" \
	  > "$$0/$$name.log" 2>&1 || true' $(FORMAL_DIR)
	@failed=0; \
	while read -r job name task; do \
	  dir=$(FORMAL_DIR)/$$name$${task:+_$$task}; \
	  status=$$(awk 'NR == 1 { print $$1 }' $$dir/status 2>/dev/null || true); \
	  seconds=$$(sed -n 's/.*summary: Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$dir/logfile.txt 2>/dev/null || true); \
	  printf '%-16s %-12s %-8s %s s\n' "$$name" "$${task:--}" "$${status:-MISSING}" "$${seconds:-?}"; \
	  [ "$$status" = PASS ] || failed=1; \
	done < $(FORMAL_DIR)/runs.txt; \
	[ $$failed -eq 0 ] || { echo "formal: FAILED (logs in $(FORMAL_DIR))"; exit 1; }
	@echo "formal: passed"

# ============================================================================
# Synthesis and layout
# ============================================================================
# make synth keeps the hierarchy, because the flat netlist of the whole chip
# misses timing where the hierarchical one meets. The unit layouts stay flat
# (syn/config.mk). The flow rebuilds by file time only, so the flat run
# has a folder of its own.
SYNTH_HIERARCHICAL ?= 1
SYNTH_HOME = $(CURDIR)/$(BUILD)/syn/$(if $(filter 0,$(SYNTH_HIERARCHICAL)),chip_flat,chip)

synth: check-filelist
	@test -d $(FLOW_HOME) || { echo "error: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }
	OVF_DATA_PINS_ONLY=1 $(ORFS) WORK_HOME=$(SYNTH_HOME) OVF_SIZE=chip \
	  SYNTH_HIERARCHICAL=$(SYNTH_HIERARCHICAL) synth-report
	$(PYTHON) scripts/synth_summary.py $(SYNTH_HOME)/reports/asap7/$(TOP)_chip/base

# make pnr lays out each unit as a design of its own at the test size or at
# its PNR_PARAMS_* size, because the whole block is past the flow's practical
# size. PNR_UNITS picks the units, and UNIT_LIST_* gives each one its file list.
# The logic of ovf_top around the units (the reset synchronizer and the round
# time queue) is laid out as ovf_top_glue, ovf_top with its units cut out
# (syn/config.mk).
TOP_UNITS  := ovf_regs ovf_trigger ovf_peak ovf_ingest ovf_dma \
              ovf_decimator ovf_norm_requant ovf_norm_stats ovf_rfi \
              ovf_mf ovf_cluster ovf_state_mem ovf_dd_engine
PNR_UNITS ?= $(TOP_UNITS) ovf_top_glue

UNIT_LIST_ovf_top_glue     := rtl/ovf_top.f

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

# Units past 40,000 cells at the test size are laid out at a reduced size of
# their own parameters, as the sign-off rules allow, because the router needs
# about 0.4 MB a cell. Each set keeps every stage and kind of memory. The
# decimator grows N_CHAN so that its sum RAMs are macros as in the chip.
# The state memory keeps its macro type with two beams and a write buffer
# of four, because the router's memory grows with the core its macro row
# needs.
# ovf_rfi keeps the test size, because its smaller sets save under a tenth.
PNR_PARAMS_ovf_decimator   := N_BEAM 4 N_CHAN 128 N_DM 128 STREAM_WORDS 6144
PNR_PARAMS_ovf_state_mem   := N_BEAM 2 N_CHAN 64 N_DM 64 STREAM_WORDS 1536 SM_LANES 2 SM_BANKS 4 \
                              SM_WBUF_DEPTH 4
PNR_PARAMS_ovf_cluster     := N_BEAM 2 N_CHAN 64 N_DM 128 STREAM_WORDS 6144
PNR_PARAMS_ovf_dd_engine   := N_BEAM 2 N_CHAN 32 N_DM 64 STREAM_WORDS 1536
PNR_PARAMS_ovf_mf          := N_BEAM 2 N_CHAN 32 N_DM 32 STREAM_WORDS 512

# Units past the machine's memory at every legal size are laid out as the
# modules of their own hierarchy, each alone from the unit's file list,
# layout parameters, configuration and SDC. Each module is laid out once,
# whatever its number of instances. The logic of the unit's own top module
# around them is laid out as one more block, <unit>_glue (syn/config.mk).
PNR_SPLIT_UNITS := ovf_dd_engine ovf_mf

SUB_BLOCKS_ovf_dd_engine := ovf_dd_jobbuf ovf_dd_plan ovf_dd_seq ovf_dd_issue ovf_dd_lane \
                            ovf_dd_bank_fifo ovf_dd_trial_out ovf_dd_engine_glue
SUB_BLOCKS_ovf_mf        := ovf_mf_ram ovf_mf_tables ovf_mf_box ovf_mf_stats ovf_mf_snr ovf_mf_glue

# Modules cut out of each glue block
$(foreach unit,$(PNR_SPLIT_UNITS),$(eval export OVF_GLUE_CUT_$(unit) := $(filter-out %_glue,$(SUB_BLOCKS_$(unit)))))
export OVF_GLUE_CUT_ovf_top := $(TOP_UNITS)

define SUB_BLOCK
UNIT_LIST_$(1)  := $$(UNIT_LIST_$(2))
PNR_PARAMS_$(1) := $$(PNR_PARAMS_$(2))
PNR_CORES_$(1)  := 2
endef
$(foreach unit,$(PNR_SPLIT_UNITS),$(foreach block,$(SUB_BLOCKS_$(unit)),$(eval $(call SUB_BLOCK,$(block),$(unit)))))

# ovf_dd_bank_fifo alone is the engine's level FIFO, sized as the engine
# sizes it at its layout parameters (STATE_W by 2 * N_BEAM * N_DM). The
# trial FIFO inside ovf_dd_trial_out is laid out with that module.
PNR_PARAMS_ovf_dd_bank_fifo += WIDTH 9 DEPTH 256

# ovf_mf_tables holds 22 tables of N_DM words, two seed tables of 32 bits and
# twenty factor tables of 16 bits. At the unit's N_DM = 32 they fall under the
# 4,096-bit flop limit and are built as flop arrays (70,304 cells). N_DM = 512
# is the smallest size at which every table is a macro, fakeram7_256x32 as at
# the chip size, and gives 5,765 cells and 44 macros.
PNR_PARAMS_ovf_mf_tables := N_BEAM 2 N_CHAN 32 N_DM 512 STREAM_WORDS 512

PNR_BLOCKS = $(strip $(filter-out $(PNR_SPLIT_UNITS),$(PNR_UNITS)) \
             $(foreach unit,$(filter $(PNR_SPLIT_UNITS),$(PNR_UNITS)),$(SUB_BLOCKS_$(unit))))

# Router threads of each layout. Most of the router's memory is held by
# finished workers awaiting write-back, which the thread count does not
# change, so ovf_ingest, ovf_rfi and ovf_cluster run on four. The modules of
# split units run on two, and on one where two once needed more memory than
# the machine had beside its other jobs.
PNR_CORES_ovf_trigger      := 1
PNR_CORES_ovf_regs         := 1
PNR_CORES_ovf_norm_requant := 1
PNR_CORES_ovf_norm_stats   := 2
PNR_CORES_ovf_peak         := 2
PNR_CORES_ovf_dma          := 1
PNR_CORES_ovf_ingest       := 4
PNR_CORES_ovf_decimator    := 2
PNR_CORES_ovf_state_mem    := 2
PNR_CORES_ovf_rfi          := 4
PNR_CORES_ovf_cluster      := 4
PNR_CORES_ovf_dd_jobbuf    := 1
PNR_CORES_ovf_dd_trial_out := 1
PNR_CORES_ovf_mf_ram       := 2
PNR_CORES_ovf_mf_tables    := 1
PNR_CORES_ovf_mf_stats     := 1
PNR_CORES_ovf_top_glue     := 2

# Memory of each layout in GB, the peak of its last run (implementation
# document, section Layout) plus about 10%, rounded up to 0.5 GB. A module
# measured on one thread that now runs on two gets 0.3 GB for the second
# thread (section Router memory). ovf_rfi is taken from its 16.3 GB on four
# threads, because its last run routed on three. ovf_cluster needs more than
# a 24 GiB machine less the reserve, so it runs alone.
PNR_MEMORY_ovf_trigger        := 1.5
PNR_MEMORY_ovf_regs           := 4.0
PNR_MEMORY_ovf_norm_requant   := 6.0
PNR_MEMORY_ovf_norm_stats     := 10.0
PNR_MEMORY_ovf_peak           := 6.5
PNR_MEMORY_ovf_dma            := 4.0
PNR_MEMORY_ovf_ingest         := 12.5
PNR_MEMORY_ovf_decimator      := 8.5
PNR_MEMORY_ovf_state_mem      := 9.0
PNR_MEMORY_ovf_rfi            := 18.0
PNR_MEMORY_ovf_cluster        := 25.0
PNR_MEMORY_ovf_dd_seq         := 2.5
PNR_MEMORY_ovf_dd_lane        := 2.0
PNR_MEMORY_ovf_dd_jobbuf      := 5.0
PNR_MEMORY_ovf_dd_plan        := 5.0
PNR_MEMORY_ovf_dd_trial_out   := 7.5
PNR_MEMORY_ovf_dd_bank_fifo   := 6.5
PNR_MEMORY_ovf_dd_issue       := 8.5
PNR_MEMORY_ovf_mf_stats       := 5.0
PNR_MEMORY_ovf_mf_box         := 2.0
PNR_MEMORY_ovf_mf_snr         := 9.5
PNR_MEMORY_ovf_mf_ram         := 12.5
PNR_MEMORY_ovf_mf_tables      := 13.0
PNR_MEMORY_ovf_dd_engine_glue := 5.5
PNR_MEMORY_ovf_mf_glue        := 7.0
PNR_MEMORY_ovf_top_glue       := 9.5

# Budgets of make pnr. An empty PNR_MEMORY gives the machine's memory less
# 1.5 GB. PNR_ARGS goes to scripts/run_pnr.py (--dry-run prints the start
# order and stops make pnr there).
PNR_MEMORY  ?=
PNR_THREADS ?= $(shell nproc)
PNR_ARGS    ?=

PNR_HOME     = $(CURDIR)/$(BUILD)/pnr
PNR_LOG_HOME = $(PNR_HOME)/run
PNR_JOBS     = $(foreach block,$(PNR_BLOCKS),$(block)=$(PNR_MEMORY_$(block)):$(PNR_CORES_$(block)))

UNIT_FLOW = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk OVF_TOP=$* \
            OVF_FILELIST=$(UNIT_LIST_$*) OVF_SIZE=test OVF_PARAMS="$(PNR_PARAMS_$*)" \
            WORK_HOME=$(PNR_HOME) $(if $(PNR_CORES_$*),NUM_CORES=$(PNR_CORES_$*))

# A block's stamp covers its parameters and, for a glue block, the modules cut
# out of it.
PNR_STAMP = $(PNR_HOME) $(1) $(UNIT_LIST_$(1)) \
            "$(PNR_PARAMS_$(1)) $(OVF_GLUE_CUT_$(patsubst %_glue,%,$(filter %_glue,$(1))))"
PNR_FRESH = $(PYTHON) scripts/pnr_stamp.py $(call PNR_STAMP,$*)

# Every block is laid out even after one fails, so that one run shows them
# all. A block whose flow stopped keeps older reports, so it is failed by
# name, and a block whose stamp does not match its present inputs is failed
# whatever its reports say. Bad arguments (exit 2), a dry run (exit 3) and an
# interrupt stop make pnr before the summary.
PNR_RUN = $(PYTHON) scripts/run_pnr.py $(if $(PNR_MEMORY),--memory $(PNR_MEMORY)) \
          --threads $(PNR_THREADS) --log-dir $(PNR_LOG_HOME)

pnr:
	@status=0; \
	$(PNR_RUN) $(PNR_ARGS) $(PNR_JOBS) || status=$$?; \
	if [ $$status -ne 0 ] && [ $$status -ne 1 ]; then echo "pnr: stopped, nothing signed off"; exit $$status; fi; \
	$(foreach block,$(PNR_BLOCKS),$(PYTHON) scripts/pnr_stamp.py --check $(call PNR_STAMP,$(block)) || status=1;) \
	$(PYTHON) scripts/check_pnr.py --summary $(PNR_HOME) $(PNR_BLOCKS) || status=1; \
	if [ $$status -ne 0 ]; then echo "pnr: FAIL (logs in $(PNR_LOG_HOME))"; exit 1; fi; \
	echo "pnr: passed ($(PNR_BLOCKS))"

# Start order of make pnr, laying out nothing
pnr-order:
	@$(PNR_RUN) --dry-run $(PNR_JOBS) || [ $$? -eq 3 ]

# Modules of one split unit
pnr-sub-%:
	@test -n "$(SUB_BLOCKS_$*)" || { echo "error: $* is not laid out as sub-blocks"; exit 1; }
	$(MAKE) pnr PNR_UNITS=$*

pnr-synth-sub-%:
	@test -n "$(SUB_BLOCKS_$*)" || { echo "error: $* is not laid out as sub-blocks"; exit 1; }
	@for block in $(SUB_BLOCKS_$*); do \
	  $(MAKE) pnr-synth-$$block || exit 1; \
	done

pnr-%:
	@test -d $(FLOW_HOME) || { echo "error: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }
	@test -n "$(UNIT_LIST_$*)" || { echo "error: no file list for unit $*"; exit 1; }
	@$(PNR_FRESH)
	rm -f $(PNR_HOME)/reports/asap7/$*_test/base/6_ovf_*.rpt $(PNR_HOME)/logs/asap7/$*_test/base/6_report.log
	$(UNIT_FLOW) finish
	$(PYTHON) scripts/check_pnr.py $(PNR_HOME) $*

# Synthesis alone, to size a unit before it is laid out
pnr-synth-%:
	@test -n "$(UNIT_LIST_$*)" || { echo "error: no file list for unit $*"; exit 1; }
	@$(PNR_FRESH)
	$(UNIT_FLOW) synth

# ============================================================================
# Power
# ============================================================================
# The full-rate pulse test runs with a SAIF dump of its first POWER_CYCLES,
# about 700 rounds, so that the first pulses reach the trigger and the DMA.
# Each block of POWER_UNITS then reads its own instance of the dump on its
# clean layout in POWER_PNR_HOME, which may be another checkout's layout
# folder, or else on its netlist at the test size. Nothing is written in
# POWER_PNR_HOME, because the flow's work folders are moved to POWER_HOME.
POWER_HOME     = $(CURDIR)/$(BUILD)/power
POWER_CYCLES  ?= 1620000
POWER_UNITS   ?= $(TOP_UNITS)
POWER_PNR_HOME ?= $(PNR_HOME)

# A module laid out alone reads the instances of it inside its unit, given
# as paths from ovf_top joined by '.', and each instance gets a report of its
# own (<module>@<instance>), because every instance sees other traffic.
POWER_INSTANCES_ovf_dd_jobbuf    := u_dd_engine.u_jobbuf
POWER_INSTANCES_ovf_dd_plan      := u_dd_engine.u_plan
POWER_INSTANCES_ovf_dd_seq       := u_dd_engine.u_seq
POWER_INSTANCES_ovf_dd_issue     := u_dd_engine.u_issue
POWER_INSTANCES_ovf_dd_lane      := $(foreach lane,0 1 2 3,u_dd_engine.g_lane[$(lane)].u_lane)
POWER_INSTANCES_ovf_dd_bank_fifo := u_dd_engine.u_level_fifo
POWER_INSTANCES_ovf_dd_trial_out := u_dd_engine.u_trial_out
POWER_INSTANCES_ovf_mf_ram       := u_mf.u_ram
POWER_INSTANCES_ovf_mf_tables    := u_mf.u_tables
POWER_INSTANCES_ovf_mf_box       := u_mf.u_box
POWER_INSTANCES_ovf_mf_stats     := u_mf.u_stats
POWER_INSTANCES_ovf_mf_snr       := u_mf.u_snr

power_instances = $(or $(POWER_INSTANCES_$(1)),u_$(patsubst ovf_%,%,$(1)))
power_reports   = $(if $(POWER_INSTANCES_$(1)),$(addprefix $(1)@,$(POWER_INSTANCES_$(1))),$(1))
POWER_REPORTS   = $(foreach unit,$(POWER_UNITS),$(call power_reports,$(unit)))

.PHONY: power-activity power-summary power-synth

power: power-activity
	@failed=""; \
	for unit in $(POWER_UNITS); do \
	  $(MAKE) power-$$unit || failed="$$failed $$unit"; \
	done; \
	$(PYTHON) scripts/power.py summary $(POWER_HOME) $(foreach name,$(POWER_REPORTS),'$(name)') || \
	  failed="$$failed summary"; \
	if [ -n "$$failed" ]; then echo "power: FAIL ($$failed )"; exit 1; fi
	@echo "power: passed ($(POWER_UNITS))"

power-activity:
	$(PYTHON) scripts/power.py activity $(POWER_HOME) $(POWER_CYCLES)

power-summary:
	$(PYTHON) scripts/power.py summary $(POWER_HOME) $(foreach name,$(POWER_REPORTS),'$(name)')

# A unit without a clean layout at hand is measured on its netlist at the
# test size, before placement, which make power synthesizes where it is
# missing. POWER_SYN_HOME may name another checkout's folder instead, to
# measure the netlist of other RTL against the same dump.
POWER_SYN_HOME ?= $(POWER_HOME)/syn

power-synth-%:
	@test -n "$(UNIT_LIST_$*)" || { echo "error: no file list for unit $*"; exit 1; }
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk OVF_TOP=$* \
	  OVF_FILELIST=$(UNIT_LIST_$*) OVF_SIZE=test WORK_HOME=$(POWER_HOME)/syn synth

# A unit's clean layout in POWER_PNR_HOME is measured with its parasitics,
# and otherwise its netlist in POWER_SYN_HOME. The instance path is quoted,
# because generate scopes carry brackets.
power-%:
	@test -n "$(UNIT_LIST_$*)" || { echo "error: no file list for unit $*"; exit 1; }
	@if [ -f $(POWER_PNR_HOME)/results/asap7/$*_test/base/6_final.odb ] && \
	    $(PYTHON) scripts/check_pnr.py $(POWER_PNR_HOME) $* > /dev/null; then \
	  source=layout; results=$(POWER_PNR_HOME)/results/asap7/$*_test/base; params="$(PNR_PARAMS_$*)"; \
	else \
	  if [ ! -f $(POWER_SYN_HOME)/results/asap7/$*_test/base/1_synth.odb ]; then \
	    test "$(POWER_SYN_HOME)" = "$(POWER_HOME)/syn" || \
	      { echo "error: $* has neither a clean layout nor a netlist at hand"; exit 1; }; \
	    $(MAKE) power-synth-$*; \
	  fi; \
	  source=netlist; results=$(POWER_SYN_HOME)/results/asap7/$*_test/base; params=""; \
	fi; \
	for instance in $(foreach name,$(call power_instances,$*),'$(name)'); do \
	  report=$(POWER_HOME)/$*$(if $(POWER_INSTANCES_$*),@$$instance); \
	  $(PYTHON) scripts/power.py scope $(POWER_HOME) "$$instance" || exit 1; \
	  rm -f "$$report.rpt" "$$report.rpt.json"; \
	  echo "power-$*: $$instance from its $$source"; \
	  OVF_SAIF=$(POWER_HOME)/top/activity.saif OVF_SCOPE="ovf_top/$$(echo "$$instance" | tr . /)" \
	    OVF_ACTIVITY="$(POWER_HOME)/top/$$instance.act" OVF_POWER_REPORT="$$report.rpt" \
	    OVF_POWER_SOURCE=$$source \
	    $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk OVF_TOP=$* \
	    OVF_FILELIST=$(UNIT_LIST_$*) OVF_SIZE=test OVF_PARAMS="$$params" \
	    WORK_HOME=$(POWER_HOME)/flow RESULTS_DIR=$$results \
	    run RUN_SCRIPT=$(CURDIR)/scripts/power_report.tcl || exit 1; \
	done

# ============================================================================
# Gate-level test
# ============================================================================
# ovf_top is synthesized at the test size with its hierarchy kept, so that
# synth_stat.txt gives the cells of every module. scripts/run_gls.py checks
# its lean cell models against the platform's models, rewrites the netlist
# onto them and runs dv/gls/test_gls.py from X in Icarus. GLS_ARGS=--verilator
# stops Icarus after the check at reset and runs the whole test in Verilator
# on the same netlist. make gls-sim runs the test on the netlist already in
# GLS_NETLIST, and make gls-rtl runs it in Verilator on the RTL.
# OVF_GLS_ROUNDS shortens the run for a quick trial.
GLS_HOME    = $(CURDIR)/$(BUILD)/gls
GLS_NETLIST ?= $(GLS_HOME)/results/asap7/$(TOP)_test/base/1_2_yosys.v
GLS_ARGS    ?=

.PHONY: gls-sim gls-rtl gls-tools

gls: check-filelist gls-tools
	@test -d $(FLOW_HOME) || { echo "error: FLOW_HOME $(FLOW_HOME) not found"; exit 1; }
	OVF_DATA_PINS_ONLY=1 $(ORFS) WORK_HOME=$(GLS_HOME) OVF_SIZE=test SYNTH_HIERARCHICAL=1 synth
	$(MAKE) gls-sim GLS_NETLIST=$(GLS_HOME)/results/asap7/$(TOP)_test/base/1_2_yosys.v

gls-sim: gls-tools
	@test -f $(GLS_NETLIST) || { echo "error: netlist $(GLS_NETLIST) not found"; exit 1; }
	$(PYTHON) scripts/run_gls.py $(GLS_ARGS) $(GLS_NETLIST) \
	  $(FLOW_HOME)/platforms/asap7/verilog/stdcell $(GLS_HOME)/sim

gls-rtl:
	@command -v verilator > /dev/null || { echo "error: verilator not found"; exit 1; }
	$(PYTHON) scripts/run_gls.py --rtl $(GLS_HOME)/rtl

gls-tools:
	@tools="iverilog vvp"; \
	if [[ " $(GLS_ARGS) " == *" --verilator "* ]]; then tools="$$tools verilator"; fi; \
	for tool in $$tools; do \
	  command -v $$tool > /dev/null || { echo "error: $$tool not found"; exit 1; }; \
	done

# ============================================================================
# Mutants
# ============================================================================
mutants:
	$(PYTHON) scripts/run_mutants.py

clean:
	rm -rf $(BUILD)
