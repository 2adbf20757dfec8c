# Gate-level checks, outside CI

# Netlists for the gate-level runs. A unit is a top module, its parameter
# overrides and the sub-modules kept out as black boxes. The flow cannot load
# a netlist with black boxes, so we stop it after Yosys, and a unit with black
# boxes is synthesized flat because the hierarchy pass needs the area of every
# module it keeps.
GATES_SYN_UNITS           = top actuator sequencer cordic
GATES_MODULE.top          = sbd_dpd
GATES_BLACKBOXES.top      = sbd_chain sbd_engine
GATES_MODULE.actuator     = sbd_actuator
GATES_BLACKBOXES.actuator = sbd_act_lane
GATES_MODULE.sequencer    = sbd_sequencer
GATES_MODULE.cordic       = sbd_cordic
GATES_PARAMS.cordic       = USER_W 5

GATES_DIR      = $(BUILD)/gates
GATES_SYN_DIR  = $(GATES_DIR)/syn
gates_netlist  = $(GATES_SYN_DIR)/$(1)/results/asap7/$(GATES_MODULE.$(1))/base/1_2_yosys.v

.PHONY: gates-synth gates-synth-unit

gates-synth:
	status=0; for unit in $(GATES_SYN_UNITS); do \
	  $(MAKE) --no-print-directory gates-synth-unit UNIT=$$unit || status=1; done; exit $$status

gates-synth-unit:
	test -n "$(GATES_MODULE.$(UNIT))" || { echo "unknown gate-level unit $(UNIT)"; exit 1; }
	mkdir -p $(GATES_SYN_DIR)/$(UNIT)
	$(MAKE) -C $(GATES_SYN_DIR)/$(UNIT) $(ORFS_ARGS) SBD_STAGE=synth SBD_TOP=$(GATES_MODULE.$(UNIT)) \
	  SBD_PARAMS="$(GATES_PARAMS.$(UNIT))" SYNTH_BLACKBOXES="$(GATES_BLACKBOXES.$(UNIT))" \
	  $(if $(GATES_BLACKBOXES.$(UNIT)),SYNTH_HIERARCHICAL=0) \
	  results/asap7/$(GATES_MODULE.$(UNIT))/base/1_2_yosys.v > $(GATES_SYN_DIR)/$(UNIT)/synth.txt 2>&1 \
	  || { tail -20 $(GATES_SYN_DIR)/$(UNIT)/synth.txt; echo "FAIL synthesis of $(UNIT)"; exit 1; }

# Reset from X in Icarus. Every check names its bench, its netlists and the
# sub-modules that stay empty shells with floating outputs. A netlist can be
# replaced from the command line, for example by the routed one of a layout
# unit (GATES_NETLISTS.sequencer=build/pnr/sequencer/.../6_final.v).
GATES_CHECKS             = top actuator sequencer
GATES_NETLISTS.top       = $(call gates_netlist,top)
GATES_SHELLS.top         = sbd_chain sbd_engine
GATES_NETLISTS.actuator  = $(call gates_netlist,actuator)
GATES_SHELLS.actuator    = sbd_act_lane
GATES_NETLISTS.sequencer = $(call gates_netlist,sequencer)

GATES_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATES_CELLS    = $(wildcard $(GATES_CELL_DIR)/*RVT*.v) $(GATES_CELL_DIR)/empty.v

.PHONY: gates gates-check gates-top

gates:
	status=0; for check in $(GATES_CHECKS); do \
	  $(MAKE) --no-print-directory gates-check CHECK=$$check || status=1; done; exit $$status

gates-check:
	test -n "$(GATES_NETLISTS.$(CHECK))" || { echo "FAIL $(CHECK): no such check"; exit 1; }
	for netlist in $(GATES_NETLISTS.$(CHECK)) $(GATES_CELLS); do \
	  test -f $$netlist || { echo "FAIL $(CHECK): missing $$netlist"; exit 1; }; done
	rm -rf $(GATES_DIR)/$(CHECK)
	mkdir -p $(GATES_DIR)/$(CHECK)
	for module in $(GATES_SHELLS.$(CHECK)); do \
	  python3 dv/gates/shell.py rtl/$$module.v $(GATES_NETLISTS.$(CHECK)) > $(GATES_DIR)/$(CHECK)/$$module.v \
	    || { echo "FAIL $(CHECK): shell of $$module"; exit 1; }; done
	iverilog -g2005 -I rtl -s tb_gates_$(CHECK) -o $(GATES_DIR)/$(CHECK)/sim.vvp \
	  dv/gates/tb_gates_$(CHECK).v $(GATES_NETLISTS.$(CHECK)) \
	  $(GATES_SHELLS.$(CHECK):%=$(GATES_DIR)/$(CHECK)/%.v) $(GATES_CELLS) \
	  > $(GATES_DIR)/$(CHECK)/compile.txt 2>&1 || { cat $(GATES_DIR)/$(CHECK)/compile.txt; \
	  echo "FAIL $(CHECK): compile"; exit 1; }
	timeout 600 vvp -n $(GATES_DIR)/$(CHECK)/sim.vvp > $(GATES_DIR)/$(CHECK)/sim.txt 2>&1; \
	  cat $(GATES_DIR)/$(CHECK)/sim.txt
	grep -q '^PASS' $(GATES_DIR)/$(CHECK)/sim.txt && ! grep -q '^FAIL' $(GATES_DIR)/$(CHECK)/sim.txt \
	  || { echo "FAIL $(CHECK)"; exit 1; }
	echo "PASS $(CHECK)"

# One top-level case with a unit netlist in place of its RTL, in Verilator.
# The platform flip-flop models are swapped for our own there.
GATES_TOP_UNIT    = cordic
GATES_TOP_CELLS   = $(filter-out %_SEQ_RVT_TT_220101.v,$(GATES_CELLS)) dv/gates/asap7_flops.v
GATES_TOP_NETLIST = $(call gates_netlist,$(GATES_TOP_UNIT))
GATES_TOP_PARAMS  = $(GATES_PARAMS.$(GATES_TOP_UNIT))
GATES_TOP_CASES   = dir_isolated_peak

gates-top:
	python3 dv/gates/run_top.py --module $(GATES_MODULE.$(GATES_TOP_UNIT)) \
	  --netlist $(GATES_TOP_NETLIST) --cells $(GATES_TOP_CELLS) --only $(GATES_TOP_CASES) \
	  $(if $(GATES_TOP_PARAMS),--param $(shell echo $(GATES_TOP_PARAMS) | sed 's/\([^ ]*\) \([^ ]*\)/\1=\2/g'))
