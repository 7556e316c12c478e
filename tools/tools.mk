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

# netlist at the layout size, with the stages that the equivalence check takes as hints
NETLIST_RUN = gatesyn tools/synth.tcl $(TOP) $(RTL_LIST) $(SDC) $(SYN_LIB_DIR) $(NETLIST_DIR) \
  $(PNR_THREADS) stages NUM_PORTS=$(LAYOUT_PORTS) NUM_PRIOS=$(LAYOUT_PRIOS)

# layout: the stock flow with laypnr as its OpenROAD, from the netlist above
PNR_FLOW_RUN = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) \
  WORK_HOME=$(CURDIR)/$(PNR_DIR) OPENROAD_EXE=$(shell command -v laypnr) \
  SYNTH_NETLIST_FILES=$(CURDIR)/$(NETLIST)

# equivalence of the routed netlist with the RTL at the layout size
PNR_EQUIV_RUN = tools/equiv.sh $(PNR_RESULTS)/6_final.v $(NETLIST_DIR)/stages $(BUILD)/equiv $(SYN_LIB_DIR) \
  $(PNR_THREADS) NUM_PORTS=$(LAYOUT_PORTS) NUM_PRIOS=$(LAYOUT_PRIOS)

# gate-level runs of the netlist in the second simulator, four-state from x,
# with the kit's cell models and no timing
GATE_CELLS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v
GATE_SIM = poppy sim -nospecify --timescale 1ns/1ps --threads $(SIM2_THREADS) --build-threads $(SIM2_THREADS) \
  -G NUM_PORTS=$(LAYOUT_PORTS) -G NUM_PRIOS=$(LAYOUT_PRIOS)
GATE_RESET_RUN = $(GATE_SIM) +incdir+rtl --top slb_gate_reset_tb dv/gate/slb_gate_reset_tb.sv $(NETLIST) $(GATE_CELLS)
GATE_TEST_RUN = $(GATE_SIM) -f $(GATE_DIR)/gate_tb.f --top $(TB_TOP) \
  +define+SLB_NETLIST_PORTS=$(LAYOUT_PORTS) +define+SLB_NETLIST_PRIOS=$(LAYOUT_PRIOS) \
  +define+SLB_NUM_PORTS=$(LAYOUT_PORTS) +define+SLB_NUM_PRIOS=$(LAYOUT_PRIOS) \
  --seed $$SEED +TEST=$$TEST +SEED=$$SEED
