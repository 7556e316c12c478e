# synthesis, simulation and layout tools of this team, used by the Makefile

PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR ?= $(PLATFORM_DIR)/lib/NLDM
SYN_THREADS ?= $(JOBS)

# second simulator, from a random two-state start of the design
# One thread a run, because the runs go side by side and more threads cost
# half again the processor time for the same run.
SIM2_NAME := poppy
SIM2_THREADS ?= 1
SIM2_RUN = poppy sim -f $(TB_LIST) $$SIZE_DEFINES --top $(TB_TOP) --threads $(SIM2_THREADS) \
  --build-threads $(SIM2_THREADS) --seed $$SEED --two-state=random:$$SEED --two-state-module $(TOP) +TEST=$$TEST +SEED=$$SEED
SIM2_BUILD = poppy sim -f $(TB_LIST) --top $(TB_TOP) --lint-only

# structural checks on the whole design
ELAB_RUN = gatesyn lint --top $(TOP) --rules chip --no-latches --portable -f $(RTL_LIST)

SYNTH_RUN = gatesyn tools/synth.tcl $(SYNTH_TOP) $(RTL_LIST) $(SDC) $(SYN_LIB_DIR) \
  $(SYNTH_DIR) $(SYN_THREADS)
SYNTH_REPORT = python3 tools/synth_report.py $(SYNTH_DIR)

TOOL_VERSIONS = gatesyn --version; poppy --version; laypnr -version; eqcheck --version
