# Gate-level checks, outside CI

# Netlists for the gate-level runs. A unit is a top module, its parameter
# overrides and the sub-modules kept out as black boxes. The flow cannot load
# a netlist with black boxes, so we stop it after Yosys, and a unit with black
# boxes is synthesized flat because the hierarchy pass needs the area of every
# module it keeps.
GATES_SYN_UNITS           = top glue regs engine_regs actuator sequencer cordic
GATES_MODULE.top          = sbd_dpd
GATES_BLACKBOXES.top      = sbd_chain sbd_engine
GATES_MODULE.glue         = sbd_dpd
GATES_BLACKBOXES.glue     = sbd_chain sbd_engine sbd_regs
GATES_MODULE.regs         = sbd_regs
GATES_MODULE.engine_regs  = sbd_engine_regs
GATES_MODULE.actuator     = sbd_actuator
GATES_BLACKBOXES.actuator = sbd_act_lane
GATES_MODULE.sequencer    = sbd_sequencer
GATES_MODULE.cordic       = sbd_cordic
GATES_PARAMS.cordic       = USER_W 5

GATES_DIR      = $(BUILD)/gates
GATES_SYN_DIR  = $(GATES_DIR)/syn
gates_netlist  = $(GATES_SYN_DIR)/$(1)/results/asap7/$(GATES_MODULE.$(1))/base/1_2_yosys.v

# Routed netlist of a layout unit, and whether its layout finished
pnr_netlist    = $(PNR_DIR)/$(1)/results/asap7/$(word 1,$(PNR_UNIT.$(1)))/base/6_final.v
pnr_done       = $(shell test "$$(cat $(PNR_DIR)/$(1)/flow.status 2>/dev/null)" = 0 \
                   && test -f $(call pnr_netlist,$(1)) && echo yes)
# The routed netlist where the layout finished, the synthesized one otherwise
unit_netlist   = $(if $(call pnr_done,$(1)),$(call pnr_netlist,$(1)),$(call gates_netlist,$(1)))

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

# Reset from X in Icarus. Every check names its netlists, the sub-modules
# that stay empty shells with floating outputs and, where it is not
# tb_gates_<check>, its bench. Black boxes filled by a netlist without
# parameters are named in GATES_PLAIN. The register block and the sequencer
# drive control outputs and have layouts, so their checks take the routed
# netlist once the layout has finished in PNR_DIR. Any netlist can also be
# given on the command line (GATES_NETLISTS.sequencer=...).
GATES_CHECKS             = top regs actuator sequencer
GATES_NETLISTS.top       = $(call gates_netlist,top)
GATES_SHELLS.top         = sbd_chain sbd_engine
GATES_NETLISTS.regs      = $(call gates_netlist,glue) $(call unit_netlist,regs)
GATES_SHELLS.regs        = sbd_chain sbd_engine
GATES_PLAIN.regs         = sbd_regs
GATES_BENCH.regs         = tb_gates_top
GATES_NETLISTS.actuator  = $(call gates_netlist,actuator)
GATES_SHELLS.actuator    = sbd_act_lane
GATES_NETLISTS.sequencer = $(call unit_netlist,sequencer)

GATES_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATES_CELLS    = $(wildcard $(GATES_CELL_DIR)/*RVT*.v) $(GATES_CELL_DIR)/empty.v

GATES_BENCH    = $(or $(GATES_BENCH.$(CHECK)),tb_gates_$(CHECK))

.PHONY: gates gates-check gates-reset-x gates-top gates-top-synth gates-layouts

gates:
	status=0; for check in $(GATES_CHECKS); do \
	  $(MAKE) --no-print-directory gates-check CHECK=$$check || status=1; done; \
	  $(MAKE) --no-print-directory gates-reset-x || status=1; exit $$status

# The RTL reset check from X of make test, with the netlist of the engine
# registers, which refuse MEM_DATA reads around a reset
GATES_RESET_X_UNITS = engine_regs

gates-reset-x:
	python3 dv/tests/reset_x.py --build $(GATES_DIR)/reset_x --cells $(GATES_CELLS) \
	  --netlist $(foreach unit,$(GATES_RESET_X_UNITS),$(GATES_MODULE.$(unit))=$(call unit_netlist,$(unit)))

gates-check:
	test -n "$(GATES_NETLISTS.$(CHECK))" || { echo "FAIL $(CHECK): no such check"; exit 1; }
	for netlist in $(GATES_NETLISTS.$(CHECK)) $(GATES_CELLS); do \
	  test -f $$netlist || { echo "FAIL $(CHECK): missing $$netlist"; exit 1; }; done
	rm -rf $(GATES_DIR)/$(CHECK)
	mkdir -p $(GATES_DIR)/$(CHECK)
	for module in $(GATES_SHELLS.$(CHECK)); do \
	  python3 dv/gates/boxes.py shell rtl/$$module.v $(GATES_NETLISTS.$(CHECK)) > $(GATES_DIR)/$(CHECK)/$$module.v \
	    || { echo "FAIL $(CHECK): shell of $$module"; exit 1; }; done
	echo "$(CHECK): $(GATES_NETLISTS.$(CHECK))"
	python3 dv/gates/boxes.py join $(GATES_NETLISTS.$(CHECK)) --plain $(GATES_PLAIN.$(CHECK)) \
	  > $(GATES_DIR)/$(CHECK)/netlists.v
	iverilog -g2005 -I rtl -I dv/gates -I dv/tb -s $(GATES_BENCH) -o $(GATES_DIR)/$(CHECK)/sim.vvp \
	  dv/gates/$(GATES_BENCH).v $(GATES_DIR)/$(CHECK)/netlists.v \
	  $(GATES_SHELLS.$(CHECK):%=$(GATES_DIR)/$(CHECK)/%.v) $(GATES_CELLS) \
	  > $(GATES_DIR)/$(CHECK)/compile.txt 2>&1 || { cat $(GATES_DIR)/$(CHECK)/compile.txt; \
	  echo "FAIL $(CHECK): compile"; exit 1; }
	timeout 600 vvp -n $(GATES_DIR)/$(CHECK)/sim.vvp > $(GATES_DIR)/$(CHECK)/sim.txt 2>&1; \
	  cat $(GATES_DIR)/$(CHECK)/sim.txt
	grep -q '^PASS' $(GATES_DIR)/$(CHECK)/sim.txt && ! grep -q '^FAIL' $(GATES_DIR)/$(CHECK)/sim.txt \
	  || { echo "FAIL $(CHECK)"; exit 1; }
	echo "PASS $(CHECK)"

# One case with a unit netlist in place of its RTL, in Verilator. The
# platform flip-flop models are swapped for our own there. A case is a name
# of dv/tests/run.py, or suite:name for a closed-loop suite when only the
# adaptation engine runs the unit. We take the shortest case whose checks
# depend on the unit's results.
GATES_CASE.cordic        = dir_isolated_peak
GATES_CASE.cfr_gen       = dir_isolated_peak
GATES_CASE.regs          = dir_registers dir_register_walk dir_apb_in_reset dir_apb_held_reset
GATES_CASE.sequencer     = loop_control:control_reset_capture
GATES_CASE.engine_regs   = loop_control:control_reset_capture dir_mem_mid_reset
GATES_CASE.coef_store    = loop_control:control_verify_discard
GATES_CASE.sqrt_rom      = loop_control:control_verify_discard
GATES_CASE.stream        = loop_cases:adapt_tap_sets
GATES_CASE.reader        = loop_cases:adapt_tap_sets
GATES_CASE.divider       = loop_cases:adapt_tap_sets
GATES_CASE.align_taps    = loop_cases:adapt_tap_sets
GATES_CASE.corr_basis    = loop_cases:adapt_tap_sets
GATES_CASE.corr_sums     = loop_cases:adapt_tap_sets
GATES_CASE.corr_tree     = loop_cases:adapt_tap_sets
GATES_CASE.corr_schedule = loop_cases:adapt_tap_sets
GATES_CASE.corr_lane     = loop_cases:adapt_tap_sets
GATES_CASE.corr_readback = loop_cases:adapt_tap_sets
GATES_CASE.solver_load   = loop_cases:adapt_solution
GATES_CASE.solver_vec    = loop_cases:adapt_solution
GATES_CASE.solver_update = loop_cases:adapt_solution
GATES_CASE.solver_ctrl   = loop_cases:adapt_solution
GATES_CASE.solver_mac    = loop_cases:adapt_solution
GATES_CASE.rsqrt         = loop_cases:adapt_solution
GATES_CASE.cfr_peak      = dir_isolated_peak
GATES_CASE.cfr_alpha     = dir_isolated_peak
GATES_CASE.cfr_search_ctrl = dir_isolated_peak
GATES_CASE.cfr_alloc     = dir_isolated_peak
GATES_CASE.cfr_cancel_ctrl = dir_isolated_peak
GATES_CASE.chain_input   = dir_isolated_peak
GATES_CASE.tablegen_terms = loop_corners:corner_verify_discard
GATES_CASE.tablegen_norm  = loop_corners:corner_verify_discard
GATES_CASE.tablegen_clamp = loop_corners:corner_verify_discard
GATES_CASE.align_ctrl    = loop_cases:adapt_tap_sets
GATES_CASE.align_sums    = loop_cases:adapt_tap_sets
GATES_CASE.align_gain    = loop_cases:adapt_tap_sets
GATES_CASE.align_result  = loop_capture:capture_align_kept
GATES_CASE.ram_sp        = loop_cases:adapt_tap_sets
GATES_CASE.pass_scale    = loop_cases:adapt_solution
GATES_CASE.pass_mul      = loop_cases:adapt_solution
GATES_CASE.pass_sum      = loop_cases:adapt_solution
GATES_CASE.refine_ctrl   = loop_cases:adapt_solution
GATES_CASE.solver_cache  = loop_cases:adapt_solution
GATES_CASE.corr_rotate   = loop_cases:adapt_tap_sets
GATES_CASE.act_bank      = dir_bank_swap
GATES_CASE.act_history   = dir_bypass_switch
GATES_CASE.act_output    = dir_bypass_switch
GATES_CASE.top_glue      = dir_reset_traffic
GATES_CASE.corr_control  = loop_cases:adapt_tap_sets
GATES_CASE.corr_z_term   = loop_cases:adapt_tap_sets
# The steadiness unit takes a case with both a steady and an unsteady verify,
# so a verdict stuck either way fails it
GATES_CASE.corr_steady   = loop_steady:steady_after_at_once
GATES_CASE.capture_ctrl  = loop_cases:adapt_tap_sets
GATES_CASE.capture_rules = loop_cases:adapt_tap_sets
GATES_CASE.engine_select = loop_control:control_verify_discard
GATES_CASE.solver_route  = loop_cases:adapt_solution

# Units laid out at a reduced size match no instance of the block, so their
# netlists cannot stand in for RTL. gates-layouts names them as not run.
GATES_REDUCED = act_lane cfr_pulse cfr_subtract xcorr corr_operands pass_core coef_store

GATES_TOP_CELLS   = $(filter-out %_SEQ_RVT_TT_220101.v,$(GATES_CELLS)) dv/gates/asap7_flops.v
GATES_TOP_CASES   = $(GATES_CASE.$(GATES_TOP_UNIT))
gates_top_run     = python3 dv/gates/run_top.py --module $(1) --netlist $(2) \
                      --param $(shell echo $(3) | sed -E 's/([^ ]+) ([^ ]+)/\1=\2/g') \
                      --cells $(GATES_TOP_CELLS) --folder $(4) --case $(GATES_TOP_CASES)

# A layout unit (GATES_TOP_UNIT=solver_update) with the parameters of its
# PNR_UNIT line. An instance with other parameters keeps its RTL and is
# listed as such.
gates-top:
	test -n "$(PNR_UNIT.$(GATES_TOP_UNIT))" || { echo "FAIL no such layout unit"; exit 1; }
	test -n "$(GATES_TOP_CASES)" || { echo "FAIL no case chosen"; exit 1; }
	test -n "$(call pnr_done,$(GATES_TOP_UNIT))" || { echo "FAIL no finished layout in $(PNR_DIR)"; exit 1; }
	$(call gates_top_run,$(word 1,$(PNR_UNIT.$(GATES_TOP_UNIT))),$(call pnr_netlist,$(GATES_TOP_UNIT)),$(wordlist 2,100,$(PNR_UNIT.$(GATES_TOP_UNIT))),$(GATES_DIR)/top_$(GATES_TOP_UNIT))

# A synthesized unit of GATES_SYN_UNITS instead (GATES_TOP_UNIT=cordic)
gates-top-synth:
	test -n "$(GATES_MODULE.$(GATES_TOP_UNIT))" || { echo "FAIL $(GATES_TOP_UNIT): no such gate-level unit"; exit 1; }
	test -n "$(GATES_TOP_CASES)" || { echo "FAIL $(GATES_TOP_UNIT): no case chosen"; exit 1; }
	$(call gates_top_run,$(GATES_MODULE.$(GATES_TOP_UNIT)),$(call gates_netlist,$(GATES_TOP_UNIT)),$(GATES_PARAMS.$(GATES_TOP_UNIT)),$(GATES_DIR)/syn_top_$(GATES_TOP_UNIT))

# Every unit with a folder in PNR_DIR, one after the other. A unit whose
# layout has not finished fails like one whose case fails.
gates-layouts:
	units="$(notdir $(patsubst %/,%,$(wildcard $(PNR_DIR)/*/)))"; \
	test -n "$$units" || { echo "FAIL no layout unit in $(PNR_DIR)"; exit 1; }; \
	mkdir -p $(GATES_DIR); passed=0; failed=0; \
	skipped=0; for unit in $$units; do \
	  if echo " $(GATES_REDUCED) " | grep -q " $$unit "; then \
	    echo "NOT RUN $$unit: laid out at a reduced size"; skipped=$$((skipped + 1)); continue; fi; \
	  if $(MAKE) --no-print-directory gates-top GATES_TOP_UNIT=$$unit > $(GATES_DIR)/top_$$unit.txt 2>&1; \
	    then verdict=PASS; passed=$$((passed + 1)); else verdict=FAIL; failed=$$((failed + 1)); fi; \
	  echo "$$verdict $$unit $$(grep -h '^\(PASS\|FAIL\) ' $(GATES_DIR)/top_$$unit.txt | tail -1 | cut -d' ' -f2-)"; \
	done; \
	echo "$$passed passed, $$failed failed, $$skipped not run at a reduced size"; test $$failed = 0
