# Seablite-DPD: lint, elab, test, synth and mutants
SHELL       := /bin/bash
TOP         ?= sbd_dpd
BUILD       := build
RTL_F       := rtl/sbd.f
RTL_MACRO_F := rtl/sbd_asap7.f
MACRO_MODELS = $(wildcard dv/macros/*.v)
RTL_SOURCES  = $(filter %.v,$(shell cat $(RTL_F)))

.PHONY: all lint elab test synth mutants clean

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

# Synthesis of one chain (SYN_TOP=sbd_chain) or of the whole block (SYN_TOP=sbd_dpd)
SYN_TOP     ?= sbd_chain
SYN_DIR      = $(BUILD)/syn/$(SYN_TOP)
SYN_RESULTS  = $(SYN_DIR)/results/asap7/$(SYN_TOP)/base
SYN_LIBS     = $(FLOW_HOME)/platforms/asap7/lib/NLDM

SYN_CELLS    = AO_RVT_{c}_nldm_211120.lib.gz INVBUF_RVT_{c}_nldm_220122.lib.gz \
               OA_RVT_{c}_nldm_211120.lib.gz SEQ_RVT_{c}_nldm_220123.lib SIMPLE_RVT_{c}_nldm_211120.lib.gz
SYN_WC_LIBS  = $(addprefix $(SYN_LIBS)/asap7sc7p5t_,$(subst {c},SS,$(SYN_CELLS))) $(wildcard $(SYN_LIBS)/fakeregfile_*.lib)
SYN_BC_LIBS  = $(addprefix $(SYN_LIBS)/asap7sc7p5t_,$(subst {c},FF,$(SYN_CELLS))) $(wildcard $(SYN_LIBS)/fakeregfile_*.lib)

synth:
	mkdir -p $(SYN_DIR)
	$(MAKE) -C $(SYN_DIR) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk SBD_ROOT=$(CURDIR) SBD_TOP=$(SYN_TOP) \
	  SBD_SOURCES="$(addprefix $(CURDIR)/,$(RTL_SOURCES))" synth
	set -o pipefail; SBD_TOP=$(SYN_TOP) SBD_NETLIST=$(SYN_RESULTS)/1_2_yosys.v \
	  SBD_SDC=$(CURDIR)/syn/constraint.sdc SBD_WC_LIBS="$(SYN_WC_LIBS)" SBD_BC_LIBS="$(SYN_BC_LIBS)" \
	  sta -no_init -exit syn/sta.tcl | tee $(SYN_DIR)/sta.txt
	grep -q "^worst slack max" $(SYN_DIR)/sta.txt

include dv/mutants/mutants.mk
include dv/formal/formal.mk
include dv/coverage.mk

clean:
	rm -rf $(BUILD)
