# Seablite-DPD: lint, elab, test, synth and mutants
SHELL       := /bin/bash
TOP         ?= sbd_dpd
BUILD       := build
RTL_F       := rtl/sbd.f
RTL_MACRO_F := rtl/sbd_asap7.f
MACRO_MODELS = $(wildcard dv/macros/*.v)
RTL_SOURCES  = $(filter %.v,$(shell cat $(RTL_F)))

.PHONY: all lint elab test synth synth-keep synth-full budgets budget-check pnr pnr-unit pnr-sta pnr-check mutants clean

all: lint elab test

lint:
	verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_F)
	verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_MACRO_F) $(MACRO_MODELS)
	slang --std 1364-2005 --top $(TOP) -f $(RTL_F)
	slang --std 1364-2005 --top $(TOP) -f $(RTL_MACRO_F) $(MACRO_MODELS)

# Latches, combinational loops, undriven and multiply driven nets fail the check
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -p 'read_slang --std 1364-2005 -I rtl $(RTL_SOURCES) --top $(TOP); hierarchy -check -top $(TOP); proc; flatten; check -assert; select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr'

include dv/test.mk

# Synthesis of one module (SYN_TOP=sbd_chain, sbd_engine) and its timing at both corners
SYN_TOP     ?= sbd_chain
SYN_DIR      = $(BUILD)/syn/$(SYN_TOP)
SYN_RESULTS  = $(SYN_DIR)/results/asap7/$(SYN_TOP)/base
SYN_LIBS     = $(FLOW_HOME)/platforms/asap7/lib/NLDM

SYN_CELLS    = AO_RVT_{c}_nldm_211120.lib.gz INVBUF_RVT_{c}_nldm_220122.lib.gz \
               OA_RVT_{c}_nldm_211120.lib.gz SEQ_RVT_{c}_nldm_220123.lib SIMPLE_RVT_{c}_nldm_211120.lib.gz
SYN_MACROS  := $(shell sed -n 's/^export SBD_MACROS *= *//p' syn/config.mk)
SYN_WC_LIBS  = $(addprefix $(SYN_LIBS)/asap7sc7p5t_,$(subst {c},SS,$(SYN_CELLS))) $(SYN_MACROS:%=$(SYN_LIBS)/%.lib)
SYN_BC_LIBS  = $(addprefix $(SYN_LIBS)/asap7sc7p5t_,$(subst {c},FF,$(SYN_CELLS))) $(SYN_MACROS:%=$(SYN_LIBS)/%.lib)
ORFS_ARGS    = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk SBD_ROOT=$(CURDIR) \
               SBD_SOURCES="$(addprefix $(CURDIR)/,$(RTL_SOURCES))"

SYN_STA_ENV  = SBD_SDC=$(CURDIR)/syn/constraint.sdc SBD_STAGE=synth \
               SBD_WC_LIBS="$(SYN_WC_LIBS)" SBD_BC_LIBS="$(SYN_BC_LIBS)"

synth:
	mkdir -p $(SYN_DIR)
	$(MAKE) -C $(SYN_DIR) $(ORFS_ARGS) SBD_TOP=$(SYN_TOP) SBD_STAGE=synth synth
	set -o pipefail; SBD_TOP=$(SYN_TOP) SBD_NETLIST=$(SYN_RESULTS)/1_2_yosys.v $(SYN_STA_ENV) \
	  sta -no_init -exit syn/sta.tcl | tee $(SYN_DIR)/sta.txt
	grep -q "^worst slack max" $(SYN_DIR)/sta.txt

# One module with every layout unit below it kept, as the whole block has
# them, to derive port budgets from a smaller netlist
SYN_KEEP_DIR = $(BUILD)/syn/$(SYN_TOP)_keep

synth-keep:
	mkdir -p $(SYN_KEEP_DIR)
	rm -f $(SYN_KEEP_DIR)/results/asap7/$(SYN_TOP)/base/1_1_yosys_canonicalize.rtlil
	$(MAKE) -j1 -C $(SYN_KEEP_DIR) $(ORFS_ARGS) SBD_TOP=$(SYN_TOP) SBD_STAGE=synth \
	  $(SYN_KEEP) results/asap7/$(SYN_TOP)/base/1_2_yosys.v

# Whole block, bottom up: the chain and the engine once each with the recipe
# above, the top with both as black boxes, then the three netlists joined and
# timed together. Every step is a file, so a unit is synthesized again only
# when the RTL, the SDC or the flow settings are newer than its netlist.
SYN_UNITS      = sbd_chain sbd_engine
SYN_INPUTS     = $(RTL_SOURCES) $(wildcard rtl/*.vh) syn/config.mk syn/constraint.sdc syn/hierarchy.tcl
SYN_NETLIST    = $(BUILD)/syn/$(1)/results/asap7/$(1)/base/1_2_yosys.v
SYN_UNIT_OF    = $(notdir $(patsubst %/base/,%,$(dir $(1))))
SYN_SHELL_DIR  = $(BUILD)/syn/sbd_dpd_shell
SYN_SHELL      = results/asap7/sbd_dpd/base/1_2_yosys.v
SYN_FULL_DIR   = $(BUILD)/syn/sbd_dpd_full
SYN_KEEP       = SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/hierarchy.tcl \
                 SBD_KEEP_UNITS="$(foreach unit,$(PNR_ALL),$(word 1,$(PNR_UNIT.$(unit))))"

synth-full: $(SYN_UNITS:%=$(BUILD)/syn/%/sta.txt) $(SYN_FULL_DIR)/sta.txt
	python3 syn/synth_summary.py --syn-dir $(BUILD)/syn --full-dir $(SYN_FULL_DIR) --top sbd_dpd \
	  --units "$(SYN_UNITS)" --macros "$(SYN_MACROS)"

# Port budgets of the layout units, checked at every net bit that joins two
# units in the whole block
BUDGET_SDC ?= syn/constraint.sdc

budget-check:
	python3 syn/check_budgets.py --sdc $(BUDGET_SDC) --work $(BUILD)/budget_check \
	  --libs "$(SYN_WC_LIBS)" --sources "$(RTL_SOURCES)" $(foreach unit,$(PNR_ALL),'$(PNR_UNIT.$(unit))')

# ORFS tracks the RTL sources and the SDC but neither the include files nor
# the flow settings, so its first result is removed to make it start again.
# Its netlist and SDC share one rule without being a grouped target, so the
# flow is asked for the netlist alone, serially, or a parallel make runs
# Yosys twice. The netlists are precious, so a stopped run keeps a finished one.
.PRECIOUS: $(foreach unit,$(SYN_UNITS),$(call SYN_NETLIST,$(unit))) $(SYN_SHELL_DIR)/$(SYN_SHELL)
$(foreach unit,$(SYN_UNITS),$(call SYN_NETLIST,$(unit))): $(SYN_INPUTS)
	mkdir -p $(BUILD)/syn/$(call SYN_UNIT_OF,$@)
	rm -f $(dir $@)1_1_yosys_canonicalize.rtlil
	$(MAKE) -j1 -C $(BUILD)/syn/$(call SYN_UNIT_OF,$@) $(ORFS_ARGS) SBD_TOP=$(call SYN_UNIT_OF,$@) SBD_STAGE=synth \
	  $(SYN_KEEP) results/asap7/$(call SYN_UNIT_OF,$@)/base/1_2_yosys.v

$(BUILD)/syn/sbd_chain/sta.txt: $(call SYN_NETLIST,sbd_chain)
$(BUILD)/syn/sbd_engine/sta.txt: $(call SYN_NETLIST,sbd_engine)
$(SYN_UNITS:%=$(BUILD)/syn/%/sta.txt): $(BUILD)/syn/%/sta.txt: syn/sta.tcl syn/constraint.sdc
	set -o pipefail; SBD_TOP=$* SBD_NETLIST=$(call SYN_NETLIST,$*) $(SYN_STA_ENV) \
	  sta -no_init -exit syn/sta.tcl | tee $@.part
	grep -q "^worst slack max" $@.part
	mv $@.part $@

$(SYN_SHELL_DIR)/$(SYN_SHELL): $(SYN_INPUTS)
	mkdir -p $(SYN_SHELL_DIR)
	rm -f $(dir $@)1_1_yosys_canonicalize.rtlil
	$(MAKE) -j1 -C $(SYN_SHELL_DIR) $(ORFS_ARGS) SBD_TOP=sbd_dpd SBD_STAGE=synth \
	  SYNTH_BLACKBOXES="$(SYN_UNITS)" $(SYN_KEEP) $(SYN_SHELL)

$(SYN_FULL_DIR)/sbd_dpd.v: $(SYN_SHELL_DIR)/$(SYN_SHELL) $(foreach unit,$(SYN_UNITS),$(call SYN_NETLIST,$(unit))) syn/join_netlists.py
	mkdir -p $(SYN_FULL_DIR)
	python3 syn/join_netlists.py --top sbd_dpd --output $@.part --report $(SYN_FULL_DIR)/join.txt \
	  --libs "$(SYN_WC_LIBS)" --macros "$(SYN_MACROS)" \
	  $(SYN_SHELL_DIR)/$(SYN_SHELL) $(foreach unit,$(SYN_UNITS),$(call SYN_NETLIST,$(unit)))
	mv $@.part $@

$(SYN_FULL_DIR)/sta.txt: $(SYN_FULL_DIR)/sbd_dpd.v syn/sta_full.tcl syn/constraint.sdc
	set -o pipefail; SBD_TOP=sbd_dpd SBD_NETLIST=$< $(SYN_STA_ENV) /usr/bin/time -v -o $(SYN_FULL_DIR)/sta_usage.txt \
	  sta -no_init -exit syn/sta_full.tcl | tee $@.part
	grep -q "^worst slack max" $@.part
	mv $@.part $@

# Port budgets of the layout units from the whole-block netlist, for the
# units listed in syn/budget_units.txt and their neighbours
budgets:
	test -f $(SYN_FULL_DIR)/sbd_dpd.v || { echo "no whole-block netlist, run make synth-full first"; exit 1; }
	python3 syn/budgets.py --top sbd_dpd --netlist $(SYN_FULL_DIR)/sbd_dpd.v --libs "$(SYN_WC_LIBS)" \
	  --output syn/budgets.txt --report $(SYN_FULL_DIR)/budget_report.txt --points $(SYN_FULL_DIR)/budget_points.txt

# Layout, one unit after the other. A unit is a top module and its parameter
# overrides, and each stays below about 40,000 cells. A module past that size
# is laid out with fewer chains, lanes, tables, taps, generators or entries,
# or through the sub-modules it is built from. Containers (the top, chain,
# actuator, CFR search and cancellation, capture, alignment, correlator,
# solver, table generator and engine) are covered by their sub-units only.
PNR_UNIT.cordic          = sbd_cordic USER_W 5
PNR_UNIT.sequencer       = sbd_sequencer
PNR_UNIT.solver_ctrl     = sbd_solver_ctrl
PNR_UNIT.solver_mac      = sbd_solver_mac
PNR_UNIT.corr_lane       = sbd_corr_lane
PNR_UNIT.engine_regs     = sbd_engine_regs
PNR_UNIT.corr_readback   = sbd_corr_readback
PNR_UNIT.solver_load     = sbd_solver_load
PNR_UNIT.rsqrt           = sbd_rsqrt IN_W 34
PNR_UNIT.solver_vec      = sbd_solver_vec
PNR_UNIT.regs            = sbd_regs
PNR_UNIT.corr_sums       = sbd_corr_sums
PNR_UNIT.corr_tree       = sbd_corr_tree
PNR_UNIT.corr_schedule   = sbd_corr_schedule
PNR_UNIT.stream          = sbd_stream
PNR_UNIT.divider         = sbd_divider
PNR_UNIT.sqrt_rom        = sbd_sqrt_rom
PNR_UNIT.align_taps      = sbd_align_taps
PNR_UNIT.reader          = sbd_reader
PNR_UNIT.corr_basis      = sbd_corr_basis
PNR_UNIT.solver_update   = sbd_solver_update
PNR_UNIT.cfr_gen         = sbd_cfr_gen
PNR_UNIT.coef_store      = sbd_coef_store CHAINS 2
PNR_UNIT.act_lane        = sbd_act_lane TABLES 2 TAPS 2
PNR_UNIT.tablegen_terms  = sbd_tablegen_terms
PNR_UNIT.tablegen_norm   = sbd_tablegen_norm
PNR_UNIT.tablegen_clamp  = sbd_tablegen_clamp
PNR_UNIT.cfr_peak        = sbd_cfr_peak
PNR_UNIT.cfr_alpha       = sbd_cfr_alpha
PNR_UNIT.cfr_pulse       = sbd_cfr_pulse READERS 2 TAPS 64
PNR_UNIT.cfr_subtract    = sbd_cfr_subtract GENS 2
PNR_UNIT.align_ctrl      = sbd_align_ctrl
PNR_UNIT.align_sums      = sbd_align_fit_sums
PNR_UNIT.align_gain      = sbd_align_fit_gain
PNR_UNIT.align_result    = sbd_align_fit_result
PNR_UNIT.xcorr           = sbd_xcorr MACS 4
PNR_UNIT.ram_sp          = sbd_ram_sp DEPTH 2731 WIDTH 96 ADDR_W 12
PNR_UNIT.corr_operands   = sbd_corr_operands LANES 4 COLUMNS 8 SLOTS 8 ENTRY_W 3
PNR_UNIT.corr_rotate     = sbd_corr_rotate
PNR_UNIT.pass_core       = sbd_solver_pass_core N 8
PNR_UNIT.pass_scale      = sbd_solver_pass_scale
PNR_UNIT.pass_mul        = sbd_solver_pass_mul
PNR_UNIT.pass_sum        = sbd_solver_pass_sum
PNR_UNIT.refine_ctrl     = sbd_solver_refine_ctrl
PNR_UNIT.solver_cache    = sbd_solver_cache
PNR_UNIT.cfr_search_ctrl = sbd_cfr_search_ctrl
PNR_UNIT.cfr_alloc       = sbd_cfr_alloc
PNR_UNIT.cfr_cancel_ctrl = sbd_cfr_cancel_ctrl
PNR_UNIT.chain_input     = sbd_chain_input
PNR_UNIT.act_bank        = sbd_act_bank
PNR_UNIT.act_history     = sbd_act_history
PNR_UNIT.act_output      = sbd_act_output
PNR_UNIT.top_glue        = sbd_top_glue
PNR_UNIT.corr_control    = sbd_corr_control
PNR_UNIT.corr_z_term     = sbd_corr_z_term
PNR_UNIT.corr_steady     = sbd_corr_steady
PNR_UNIT.capture_ctrl    = sbd_capture_ctrl
PNR_UNIT.capture_rules   = sbd_capture_rules
PNR_UNIT.engine_select   = sbd_engine_select
PNR_UNIT.solver_route    = sbd_solver_route
PNR_ALL = cordic sequencer solver_ctrl solver_mac corr_lane engine_regs corr_readback \
          solver_load rsqrt solver_vec regs corr_sums corr_tree corr_schedule stream divider \
          sqrt_rom align_taps reader corr_basis solver_update cfr_gen coef_store act_lane \
          tablegen_terms tablegen_norm tablegen_clamp cfr_peak cfr_alpha cfr_pulse cfr_subtract \
          align_ctrl align_sums align_gain align_result xcorr ram_sp \
          corr_operands corr_rotate pass_core pass_scale pass_mul pass_sum refine_ctrl solver_cache \
          cfr_search_ctrl cfr_alloc cfr_cancel_ctrl chain_input \
          act_bank act_history act_output top_glue \
          corr_control corr_z_term corr_steady \
          capture_ctrl capture_rules engine_select solver_route
# Units with many ports per cell need a larger die to fit their pins
PNR_UTIL.engine_regs     = 30
PNR_UTIL.corr_readback   = 12
PNR_UTIL.corr_rotate     = 12
PNR_UTIL.top_glue        = 6
PNR_UTIL.solver_route    = 12
PNR_UTIL.engine_select   = 7
# Hold repair aims this far (ps) above zero where the routed clock of many
# macros leaves the hold of their inputs short of the repair done at CTS
PNR_HOLD_MARGIN.ram_sp   = 30
PNR_UNITS      ?= $(PNR_ALL)
# PNR_STEP=synth stops a unit after synthesis, to size it before layout
PNR_STEP       ?= finish
PNR_DIR         = $(BUILD)/pnr

# A failing unit does not stop the others; its exit status goes to
# flow.status, which the summary checks together with the reports.
pnr:
	for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || exit 1; done
	python3 syn/pnr_summary.py $(PNR_DIR) $(PNR_UNITS)

pnr-unit:
	test -n "$(PNR_UNIT.$(UNIT))" || { echo "unknown layout unit $(UNIT)"; exit 1; }
	mkdir -p $(PNR_DIR)/$(UNIT)
	echo $(PNR_UNIT.$(UNIT)) > $(PNR_DIR)/$(UNIT)/unit.txt
	rm -f $(PNR_DIR)/$(UNIT)/flow.status
	$(MAKE) -C $(PNR_DIR)/$(UNIT) $(ORFS_ARGS) SBD_STAGE=layout SBD_TOP=$(word 1,$(PNR_UNIT.$(UNIT))) \
	  SBD_PARAMS="$(wordlist 2,100,$(PNR_UNIT.$(UNIT)))" $(if $(PNR_UTIL.$(UNIT)),CORE_UTILIZATION=$(PNR_UTIL.$(UNIT))) \
	  $(if $(PNR_HOLD_MARGIN.$(UNIT)),HOLD_SLACK_MARGIN=$(PNR_HOLD_MARGIN.$(UNIT))) \
	  $(PNR_STEP) > $(PNR_DIR)/$(UNIT)/flow.txt 2>&1; \
	  echo $$? > $(PNR_DIR)/$(UNIT)/flow.status

# Netlist timing of one unit after PNR_STEP=synth, to find cuts that cannot
# close before the unit goes to layout
PNR_TOP     = $(word 1,$(PNR_UNIT.$(1)))
PNR_NETLIST = $(PNR_DIR)/$(1)/results/asap7/$(call PNR_TOP,$(1))/base/1_2_yosys.v
PNR_STA     = SBD_TOP=$(call PNR_TOP,$(1)) SBD_NETLIST=$(call PNR_NETLIST,$(1)) \
              SBD_SDC=$(CURDIR)/syn/constraint.sdc SBD_STAGE=synth SBD_WC_LIBS="$(SYN_WC_LIBS)" \
              SBD_BC_LIBS="$(SYN_BC_LIBS)" SBD_PATH_KINDS=1 sta -no_init -exit syn/sta.tcl

pnr-sta:
	test -n "$(PNR_UNIT.$(UNIT))" || { echo "unknown layout unit $(UNIT)"; exit 1; }
	set -o pipefail; $(call PNR_STA,$(UNIT)) | tee $(PNR_DIR)/$(UNIT)/sta.txt
	grep -q "^worst slack max" $(PNR_DIR)/$(UNIT)/sta.txt

# Both steps for every unit of PNR_UNITS, then one table. A unit that fails
# leaves no report behind, and the table counts it as failed.
pnr-check:
	status=0; $(MAKE) --no-print-directory -k $(PNR_UNITS:%=$(PNR_DIR)/%/sta.txt) || status=1; \
	  python3 syn/pnr_summary.py --before-placement $(PNR_DIR) $(PNR_UNITS) && exit $$status

# Synthesis takes only the clock period from the SDC, so a unit netlist
# follows the RTL, the flow settings and the period, and a change of the
# budgets only times the netlists again. The period is kept in the name of
# an empty file.
PNR_PERIOD      := $(PNR_DIR)/clock_period_$(shell sed -n 's/^set clk_period *//p' syn/constraint.sdc)
PNR_SYN_INPUTS   = $(RTL_SOURCES) $(wildcard rtl/*.vh) syn/config.mk $(PNR_PERIOD)
PNR_STA_INPUTS   = syn/sta.tcl syn/constraint.sdc $(wildcard syn/budgets.txt)

$(PNR_PERIOD):
	mkdir -p $(PNR_DIR)
	rm -f $(PNR_DIR)/clock_period_*
	touch $@

define PNR_SYNTH
$(call PNR_NETLIST,$(1)): $(PNR_SYN_INPUTS)
	mkdir -p $(PNR_DIR)/$(1)
	rm -f $(PNR_DIR)/$(1)/sta.txt $$(dir $$@)1_1_yosys_canonicalize.rtlil
	echo $(PNR_UNIT.$(1)) > $(PNR_DIR)/$(1)/unit.txt
	$$(MAKE) -j1 -C $(PNR_DIR)/$(1) $$(ORFS_ARGS) SBD_STAGE=layout SBD_TOP=$(call PNR_TOP,$(1)) \
	  SBD_PARAMS="$(wordlist 2,100,$(PNR_UNIT.$(1)))" results/asap7/$(call PNR_TOP,$(1))/base/1_2_yosys.v \
	  > $(PNR_DIR)/$(1)/synth.txt 2>&1 || { tail -20 $(PNR_DIR)/$(1)/synth.txt; exit 1; }
endef
$(foreach unit,$(PNR_ALL),$(eval $(call PNR_SYNTH,$(unit))))
.PRECIOUS: $(foreach unit,$(PNR_ALL),$(call PNR_NETLIST,$(unit)))

$(foreach unit,$(PNR_ALL),$(eval $(PNR_DIR)/$(unit)/sta.txt: $(call PNR_NETLIST,$(unit))))
$(PNR_ALL:%=$(PNR_DIR)/%/sta.txt): $(PNR_DIR)/%/sta.txt: $(PNR_STA_INPUTS)
	rm -f $@
	$(call PNR_STA,$*) > $@.part
	grep -q "^worst slack max" $@.part
	mv $@.part $@

include dv/gates/gates.mk
include dv/mutants/mutants.mk
include dv/formal/formal.mk
include dv/coverage.mk

clean:
	rm -rf $(BUILD)
