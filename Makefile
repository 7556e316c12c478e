TOP := slb_top
RTL_LIST := rtl/slb_top.f
LINT_WAIVERS := rtl/slb_lint.vlt
SDC := syn/slb_top.sdc
TB_TOP := slb_tb
TB_LIST := dv/slb_tb.f
TEST_LIST := dv/tests.list
BUILD := build
BLOCK_BUILD = $(BUILD)
JOBS ?= 2
# The Verilator build compiles on every processor whatever JOBS is, because
# it runs before any Verilator run and decides the time of a single test.
BUILD_JOBS ?= $(shell nproc)
SMALL_PORTS := 2
SMALL_PRIOS := 2

# The egress scheduler is built beside the engine from the same rules. Its
# targets end in -sch and take the values below, and BLOCK=engine or
# BLOCK=sch restricts lint, test, elab, synth and mutants to one block.
BLOCKS := engine sch
BLOCK ?= $(BLOCKS)
ifneq ($(filter-out $(BLOCKS),$(BLOCK)),)
$(error BLOCK is engine or sch, not $(BLOCK))
endif
%-sch: TOP = slb_sch_top
%-sch: RTL_LIST = rtl/slb_sch_top.f
%-sch: LINT_WAIVERS = rtl/slb_sch_lint.vlt
%-sch: SDC = syn/slb_sch_top.sdc
%-sch: TB_TOP = slb_sch_tb
%-sch: TB_LIST = dv/sch/slb_sch_tb.f
%-sch: TEST_LIST = dv/sch/tests.list
%-sch: BLOCK_BUILD = $(BUILD)/sch
# CI builds and runs the scheduler's tests on fewer processors, so that they
# and the engine's full-size build and runs do not run out of memory together
SCH_BUILD_JOBS ?= $(shell nproc)
%-sch: BUILD_JOBS = $(SCH_BUILD_JOBS)
ifndef SCH_JOBS
SCH_JOBS := $(JOBS)
endif
%-sch: override JOBS = $(SCH_JOBS)

# a test or unit name tells its block, and the blocks that a target runs on
block_of = $(if $(filter sch_% slb_sch_%,$(1)),sch,engine)
blocks_for = $(if $(1),$(or $(filter $(call block_of,$(1)),$(BLOCK)),$(error $(1) is not of BLOCK=$(BLOCK))),$(BLOCK))

# make test SIMS=second runs the second simulator alone
SIMS ?= both

# make test PORTS=2 PRIOS=2 builds the testbench at that size, in its own
# build folder, and runs one test or the list's rows of that size
PORTS ?=
PRIOS ?=
TEST_SIZE = $(if $(PORTS)$(PRIOS),$(or $(PORTS),16)x$(or $(PRIOS),8))

# make synth UNIT=slb_adm synthesizes one unit alone under the same constraints
UNIT ?=
SYNTH_TOP = $(or $(UNIT),$(TOP))
SYNTH_DIR = $(BLOCK_BUILD)/synth$(if $(filter-out $(TOP),$(SYNTH_TOP)),/$(UNIT))

# layout, its netlist and the gate-level checks, at the reduced size that
# pnr/config.mk sets
PNR_CONFIG := pnr/config.mk
LAYOUT_PORTS := $(shell sed -n 's/^export LAYOUT_PORTS *= *//p' $(PNR_CONFIG))
LAYOUT_PRIOS := $(shell sed -n 's/^export LAYOUT_PRIOS *= *//p' $(PNR_CONFIG))
NETLIST_DIR := $(BUILD)/netlist
NETLIST := $(NETLIST_DIR)/$(TOP).v
PNR_DIR := $(BUILD)/pnr
PNR_REPORTS = $(PNR_DIR)/reports/asap7/$(TOP)/base
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(TOP)/base
PNR_THREADS ?= 4
GATE_DIR := $(BUILD)/gate

include tools/tools.mk

# compiler cache of the test build
# Paths are taken relative to the work tree, so a clone in another folder hits
# the objects of the files that its change does not reach.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_BASEDIR := $(CURDIR)
endif

# line and branch coverage of the design, and the testbench's cover points
VL_COVERAGE := --coverage-line --coverage-user dv/coverage/slb_coverage.vlt

# One object per generated file, so that a one-line change recompiles only
# the few files it reaches. Run-once code is built without optimisation.
# The fast and slow options must differ, because the precompiled header is
# not reproducible and the cache would give both the same one.
VL_COMMON = --binary --timing --assert --x-initial unique -Wno-fatal --output-groups 0 \
  --top-module $(TB_TOP) -f $(TB_LIST) $(VL_COVERAGE)
VL_OPT ?= -O1
VL_OPT_SLOW := -O0
vl_opt = -MAKEFLAGS OPT_FAST=$(1) -MAKEFLAGS OPT_SLOW=$(VL_OPT_SLOW) -MAKEFLAGS OPT_GLOBAL=$(1)
VL_FLAGS = $(VL_COMMON) -j $(BUILD_JOBS) $(call vl_opt,$(VL_OPT))

# The test runner sets SIZE_DEFINES and SIZE_SUFFIX for each size it builds,
# both empty at full size.
VL_DIR = $(BLOCK_BUILD)/verilator
VL_BUILD = verilator $(VL_FLAGS) $$SIZE_DEFINES -Mdir $(VL_DIR)$$SIZE_SUFFIX

# a seed of 0 would make Verilator draw its own, so it gets SEED + 1
VL_RUN = $(VL_DIR)$$SIZE_SUFFIX/V$(TB_TOP) +verilator+rand+reset+2 +verilator+seed+$$((SEED + 1)) \
  +verilator+coverage+file+$$COVERAGE_FILE +TEST=$$TEST +SEED=$$SEED

COVERAGE_REPORT = python3 dv/coverage/report.py --list dv/tests.list --runs $(BUILD)/tests \
  --exclude dv/coverage/exclude.txt --out $(BUILD)/coverage

VL_LINT = verilator --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS) -f $(RTL_LIST)
SLANG_LINT = slang --quiet -Werror --top $(TOP) -f $(RTL_LIST)

BLOCK_STEPS := lint-verilator lint-verilator-small lint-slang lint-slang-small test elab synth mutants

.PHONY: all lint test elab synth coverage coverage-report formal formal-controls mutants mutant-equiv \
  filelist versions clean netlist pnr pnr-check pnr-equiv gate-reset gate-test \
  $(foreach step,$(BLOCK_STEPS),$(BLOCKS:%=$(step)-%))

all: lint test elab

# every rtl/*.v is shipped in one of the blocks, and every listed file exists
FILE_LISTS := rtl/slb_top.f rtl/slb_sch_top.f
filelist:
	@for list in $(FILE_LISTS); do test -f $$list || { echo "$$list is missing"; exit 1; }; done
	@for f in rtl/*.v; do \
	  cat $(FILE_LISTS) | grep -qx "$$f" || { echo "$$f is not listed in $(FILE_LISTS)"; exit 1; }; \
	done
	@for list in $(FILE_LISTS); do for f in $$(grep -v '^+' $$list); do \
	  test -f "$$f" || { echo "$$f is listed in $$list but missing"; exit 1; }; \
	done; done

# the four lint runs of each block are independent, so make -j runs them side by side
lint: $(foreach block,$(BLOCK),lint-verilator-$(block) lint-verilator-small-$(block) \
  lint-slang-$(block) lint-slang-small-$(block))

$(BLOCKS:%=lint-verilator-%): lint-verilator-%: filelist
	$(VL_LINT)

$(BLOCKS:%=lint-verilator-small-%): lint-verilator-small-%: filelist
	$(VL_LINT) -GNUM_PORTS=$(SMALL_PORTS) -GNUM_PRIOS=$(SMALL_PRIOS)

$(BLOCKS:%=lint-slang-%): lint-slang-%: filelist
	$(SLANG_LINT)

$(BLOCKS:%=lint-slang-small-%): lint-slang-small-%: filelist
	$(SLANG_LINT) -G NUM_PORTS=$(SMALL_PORTS) -G NUM_PRIOS=$(SMALL_PRIOS)

# a test named sch_* is the scheduler's, any other the engine's
test: $(addprefix test-,$(call blocks_for,$(TEST)))

$(BLOCKS:%=test-%): test-%: filelist
	@mkdir -p $(BLOCK_BUILD)
	@VL_BUILD='$(VL_BUILD)' VL_RUN='$(VL_RUN)' SIM2_NAME='$(SIM2_NAME)' SIM2_RUN='$(SIM2_RUN)' \
	  SIMS=$(SIMS) JOBS=$(JOBS) SIZE=$(TEST_SIZE) TEST_BLOCK=$* TEST_LIST=$(TEST_LIST) \
	  TEST_OUT=$(BLOCK_BUILD)/tests dv/run_tests.sh $(if $(TEST),$(TEST) $(SEED))

# the Verilator half of the regression, then its merged coverage
coverage: filelist
	@status=0; \
	$(MAKE) --no-print-directory test-engine SIMS=verilator TEST= || status=1; \
	$(COVERAGE_REPORT) || status=1; \
	exit $$status

# coverage of the runs that make test left in the build folder
coverage-report:
	@$(COVERAGE_REPORT)

elab: $(addprefix elab-,$(BLOCK))

$(BLOCKS:%=elab-%): elab-%: filelist
	$(ELAB_RUN)
	$(ELAB_RUN) -G NUM_PORTS=$(SMALL_PORTS) -G NUM_PRIOS=$(SMALL_PRIOS)

# a unit named slb_sch_* is the scheduler's, any other the engine's
synth: $(addprefix synth-,$(call blocks_for,$(UNIT)))

$(BLOCKS:%=synth-%): synth-%: filelist
	@mkdir -p $(SYNTH_DIR)
	@echo "synthesis log: $(SYNTH_DIR)/synth.log"
	@$(SYNTH_RUN) > $(SYNTH_DIR)/synth.log 2>&1 || { tail -n 30 $(SYNTH_DIR)/synth.log; exit 1; }
	@$(SYNTH_REPORT) > $(SYNTH_DIR)/report.txt; status=$$?; cat $(SYNTH_DIR)/report.txt; exit $$status

# Synthesis and layout run niced, because other jobs share the machine.
netlist: $(NETLIST)

$(NETLIST): $(RTL_LIST) $(shell grep -v '^+' $(RTL_LIST)) $(wildcard rtl/*.vh) $(SDC) $(PNR_CONFIG) tools/synth.tcl
	@rm -rf $(NETLIST_DIR)
	@mkdir -p $(NETLIST_DIR)
	@echo "synthesis log: $(NETLIST_DIR)/synth.log"
	@nice -n 10 $(NETLIST_RUN) > $(NETLIST_DIR)/synth.log 2>&1 || { tail -n 30 $(NETLIST_DIR)/synth.log; rm -f $@; exit 1; }

# every stage of the layout starts again from the netlist
pnr: filelist $(NETLIST)
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)
	@echo "layout log: $(PNR_DIR)/flow.log"
	@nice -n 10 $(PNR_FLOW_RUN) > $(PNR_DIR)/flow.log 2>&1 || { tail -n 40 $(PNR_DIR)/flow.log; exit 1; }
	@$(MAKE) --no-print-directory pnr-check

# sign-off figures of the last layout
pnr-check:
	@python3 pnr/check.py $(PNR_REPORTS)

# the routed netlist of the last layout against the RTL
pnr-equiv:
	@test $(PNR_RESULTS)/6_final.v -nt $(NETLIST) || { echo "no layout of the current netlist: run make pnr"; exit 1; }
	@nice -n 10 $(PNR_EQUIV_RUN)

# the netlist from x: every control output known in and after reset
gate-reset: $(NETLIST)
	@mkdir -p $(GATE_DIR)
	@$(GATE_RESET_RUN) > $(GATE_DIR)/reset.log 2>&1; status=$$?; tail -n 5 $(GATE_DIR)/reset.log; exit $$status

# make gate-test TEST=random_regression SEED=1 runs one test of the regression
# on the netlist, without the bound checkers, which read the RTL's inner nets
gate-test: $(NETLIST)
	@test -n "$(TEST)" || { echo "gate-test needs TEST=name"; exit 2; }
	@mkdir -p $(GATE_DIR)
	@sed 's/^module $(TOP)\([ (]\)/module $(TOP)_netlist\1/' $(NETLIST) > $(GATE_DIR)/$(TOP)_netlist.v
	@{ grep -v -e '^-f $(RTL_LIST)$$' -e '^dv/checkers/' $(TB_LIST); echo dv/gate/slb_top_netlist_wrap.sv; \
	  echo $(GATE_DIR)/$(TOP)_netlist.v; echo $(GATE_CELLS) | tr ' ' '\n'; } > $(GATE_DIR)/gate_tb.f
	@TEST=$(TEST); SEED=$(or $(SEED),1); log=$(GATE_DIR)/$${TEST}_$${SEED}.log; echo "log: $$log"; \
	  $(GATE_TEST_RUN) > $$log 2>&1; status=$$?; tail -n 5 $$log; exit $$status


# invariants proved on unit harnesses at 2 ports by 2 priorities
formal: filelist
	@status=0; FORMAL_JOBS=$(JOBS) formal/run.sh $(BUILD)/formal || status=1; \
	FORMAL_JOBS=$(JOBS) formal/run.sh -f formal/slb_sch_props.sby $(BUILD)/formal_sch || status=1; \
	exit $$status

# each formal task against its deliberate test bug, which it must catch
formal-controls: filelist
	@status=0; FORMAL_JOBS=$(JOBS) formal/controls.sh $(BUILD)/formal/controls || status=1; \
	FORMAL_JOBS=$(JOBS) formal/controls.sh -f formal/slb_sch_props.sby -t formal/slb_sch_controls.tsv \
	  $(BUILD)/formal_sch/controls || status=1; \
	exit $$status

# the block of make mutants ID=row is that of the row's unit
MUTANT_UNIT = $(shell awk -F'\t' '$$1 == "$(firstword $(ID))" { print $$2 }' dv/mutants/table.tsv)

mutants: $(addprefix mutants-,$(call blocks_for,$(if $(ID),$(or $(MUTANT_UNIT),none))))

$(BLOCKS:%=mutants-%): mutants-%: filelist
	@MUTANT_BUILD='$(SIM2_BUILD)' MUTANT_RUN='$(SIM2_RUN)' JOBS=$(JOBS) MUTANT_OUT=$(BLOCK_BUILD)/mutants \
	  MUTANT_BLOCK=$* TEST_LIST=$(TEST_LIST) dv/mutants/run.sh $(if $(ID),$(ID),--listed)

# make mutant-equiv ID=m004 proves one mutant equivalent to the design
mutant-equiv:
	@test -n "$(ID)" || { echo "mutant-equiv needs ID=row"; exit 2; }
	@EQUIV_JOBS=$(JOBS) formal/mutant_equiv.sh $(ID) $(BUILD)/equiv

versions:
	@verilator --version; slang --version; yosys -V; sby --version; $(TOOL_VERSIONS)

clean:
	rm -rf $(BUILD)
