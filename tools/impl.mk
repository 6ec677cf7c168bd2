SYNTH_DIR := $(BUILD)/synth
SYNTH_SCRIPT := $(ROOT)/tools/synth.tcl
SYNTH_SDC := $(ROOT)/syn/els_psramc.sdc
SYNTH_THREADS ?= 2
# The 128 x 64 buffers go to the register-file macro, or to flops with SYNTH_RAM=flops
SYNTH_RAM ?= macro
SYNTH_DEFINES ?=
SYNTH_ALL_DEFINES = $(if $(filter macro,$(SYNTH_RAM)),ELS_RAM_MACRO) $(SYNTH_DEFINES)
SYNTH_UNITS := els_sys_port els_xip els_addr_dec els_regs els_pred els_pwr els_sched els_seq \
  els_rdp els_wrp els_wbuf els_rbuf els_train els_trk els_mnt_arb els_chan
SYNTH_REPORTS := summary.txt results.rpt cells.rpt paths.rpt reg2reg.rpt endpoints.rpt estimate.rpt

LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
CELL_LIBS := $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(LIB_DIR)/fakeregfile_128x64.lib

PNR_CONFIG := $(ROOT)/syn/config.mk
PNR_TOP ?= $(TOP)
# Unit by unit layout is a secondary check. els_chan is covered by its own units.
PNR_UNITS ?= $(filter-out els_chan,$(SYNTH_UNITS))
PNR_CORES ?= 4
PNR_TIMEOUT ?= 3600
# Extra flow variables, such as CORE_UTILIZATION for a small unit
PNR_ARGS ?=
LAYPNR ?= /usr/local/bin/laypnr
PNR_DIR = $(BUILD)/pnr/$(PNR_TOP)
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(PNR_TOP)/base
PNR_REPORTS = $(PNR_DIR)/reports/asap7/$(PNR_TOP)/base
unit_dir = $(if $(filter $(TOP),$(1)),$(SYNTH_DIR),$(SYNTH_DIR)/units/$(1))
PNR_NETLIST = $(call unit_dir,$(PNR_TOP))/$(PNR_TOP).v
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(PNR_TOP) \
  OPENROAD_EXE=$(LAYPNR) WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES) $(PNR_ARGS)

EQ_NETLIST ?= synth
EQ_DIR = $(BUILD)/eqcheck/$(PNR_TOP)-$(EQ_NETLIST)
EQ_BUDGET ?= 1500
EQ_SOURCE = $(if $(filter routed,$(EQ_NETLIST)),$(PNR_RESULTS)/6_final.v,$(PNR_NETLIST))

# Sub-makes read the same makefile as this run
SUB_MAKE = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))
comma := ,
space := $(subst ,, )

# SYNTHESIS
# Synthesis of one module, $(1), into the folder $(2), with the reference
# for the equivalence check written from the same sources. Fails unless
# every report is there and the setup slack is not negative.
define synth_one
mkdir -p $(2) && cd $(2) && TMPDIR=/tmp gatesyn $(SYNTH_SCRIPT) $(1) $(RTL_F) $(SYNTH_SDC) $(2) \
  $(SYNTH_THREADS) $(SYNTH_ALL_DEFINES) > $(2)/synth.log 2>&1 || { tail -20 $(2)/synth.log; exit 1; }; \
for report in $(SYNTH_REPORTS) $(1).v; do \
  test -s $(2)/$$report || { echo "missing report $(2)/$$report"; exit 1; }; \
done; \
mkdir -p $(2)/ref && gatesyn ref --top $(1) $(addprefix --lib ,$(CELL_LIBS)) -D ELS_ASAP7_CELLS \
  $(addprefix -D ,$(SYNTH_ALL_DEFINES)) -o $(2)/ref/ref.v --findings $(2)/ref/findings.txt -F $(RTL_F) \
  > $(2)/ref/ref.log 2>&1 || { tail $(2)/ref/ref.log; exit 1; }; \
cat $(2)/summary.txt; \
awk '$$1 == "worst_slack_ps" { found = 1; if ($$2 < 0) bad = 1 } \
  END { if (!found) print "no slack in summary"; if (!found || bad) exit 1 }' $(2)/summary.txt
endef

# The whole design, then each unit alone
.PHONY: synth synth-units $(addprefix synth-unit-,$(SYNTH_UNITS))
synth:
	@$(call synth_one,$(TOP),$(SYNTH_DIR))

$(addprefix synth-unit-,$(SYNTH_UNITS)): synth-unit-%:
	@$(call synth_one,$*,$(SYNTH_DIR)/units/$*)

# Every unit runs, then the target fails if any of them did
synth-units:
	@mkdir -p $(SYNTH_DIR)/units; rm -f $(SYNTH_DIR)/units/summary.txt; failed=""; \
	for unit in $(SYNTH_UNITS); do \
	  ( $(call synth_one,$$unit,$(SYNTH_DIR)/units/$$unit) ) > $(SYNTH_DIR)/units/$$unit.out 2>&1 \
	    || failed="$$failed $$unit"; \
	  awk '{ printf "%s ", $$0 } END { print "" }' $(SYNTH_DIR)/units/$$unit/summary.txt \
	    >> $(SYNTH_DIR)/units/summary.txt 2>/dev/null; \
	done; \
	cat $(SYNTH_DIR)/units/summary.txt; \
	if [ -n "$$failed" ]; then echo "units that fail:$$failed"; exit 1; fi

# PLACE AND ROUTE
# The flow takes the netlist as it is and redoes every stage on each call.
# Its wall time is kept beside the reports.
.PHONY: pnr pnr-flow pnr-check pnr-units
pnr-flow: $(if $(filter $(TOP),$(PNR_TOP)),synth,synth-unit-$(PNR_TOP))
	@rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)
	@start=$$(date +%s); \
	cd $(PNR_DIR) && TMPDIR=/tmp timeout $(PNR_TIMEOUT) $(PNR_FLOW) SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
	  > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -30 $(PNR_DIR)/flow.log; exit 1; }; \
	echo "flow_seconds $$(( $$(date +%s) - start ))" > $(PNR_DIR)/flow_time.txt

# Area, utilization, macros, setup and hold at each corner on the extracted
# layout and nets without wires come from syn/els_pnr_report.tcl, run by the
# flow's run target. The DRC count comes from the router's report.
PNR_FIGURES = $(PNR_DIR)/figures.txt

pnr-check:
	@for file in $(PNR_RESULTS)/6_final.gds $(PNR_RESULTS)/6_final.odb $(PNR_RESULTS)/6_final.v \
	  $(PNR_RESULTS)/6_final.spef $(PNR_REPORTS)/6_finish.rpt $(PNR_REPORTS)/5_route_drc.rpt; do \
	  test -e $$file || { echo "missing $$file"; exit 1; }; \
	done
	@rm -f $(PNR_FIGURES) $(PNR_REPORTS)/els_figures.txt
	@cd $(PNR_DIR) && $(PNR_FLOW) RUN_SCRIPT=$(ROOT)/syn/els_pnr_report.tcl RUN_LOG_NAME_STEM=figures run \
	  > $(PNR_DIR)/figures.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/figures.log; exit 1; }
	@{ cat $(PNR_REPORTS)/els_figures.txt; \
	  echo "drc_violations $$(grep -c 'violation type' $(PNR_REPORTS)/5_route_drc.rpt)"; \
	  cat $(PNR_DIR)/flow_time.txt 2>/dev/null; } > $(PNR_FIGURES)
	@cat $(PNR_FIGURES)
	@awk '$$1 == "unrouted_nets" || $$1 == "drc_violations" { counts++; if ($$2 != 0) bad = 1 } \
	  /_slack_ps/ { found++; if ($$2 < 0) bad = 1 } \
	  END { if (found < 4 || counts < 2 || bad) exit 1 }' $(PNR_FIGURES)

# PNR_TOP, the whole design by default, through the flow, the layout checks
# and the equivalence of its routed netlist
pnr: pnr-flow
	@$(SUB_MAKE) pnr-check
	@$(SUB_MAKE) eqcheck EQ_NETLIST=routed

# Every unit runs, then the target fails if any of them did
pnr-units:
	@failed=""; for unit in $(PNR_UNITS); do \
	  echo "== $$unit"; \
	  $(SUB_MAKE) pnr PNR_TOP=$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "units that fail:$$failed"; exit 1; fi

# EQUIVALENCE
# The checker refuses inputs in its working folder, so they go one folder
# below it. Units with the gated clock or a clock gate have several clocks,
# which needs the control rule off; glitches and crossings are then unchecked.
EQ_GATED_CLOCK := els_wbuf els_rbuf
EQ_CLOCK_GATE := els_chan els_psramc
EQ_CLOCKS = 'clk'$(if $(filter $(PNR_TOP),$(EQ_GATED_CLOCK)),$(comma) 'gclk')

define EQ_JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$(PNR_TOP)'
verilog_design2_top: '$(PNR_TOP)'
liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(CELL_LIBS),'$(lib)'))]
mode: replace
golden_x: free
coarse_cells: true
clock: [$(EQ_CLOCKS)]
hints: ['in/st']
budget_wall_s: $(EQ_BUDGET)
threads: $(SYNTH_THREADS)
report_json: 'report.json'
log_file: 'eqcheck.log'
$(if $(filter $(PNR_TOP),$(EQ_GATED_CLOCK) $(EQ_CLOCK_GATE)),control_rule: off)
endef

# The netlist of PNR_TOP against its RTL, synthesized or with EQ_NETLIST=routed
.PHONY: eqcheck eqcheck-inputs
eqcheck-inputs:
	@test -s $(EQ_SOURCE) || { echo "missing netlist $(EQ_SOURCE)"; exit 1; }
	@test -s $(call unit_dir,$(PNR_TOP))/ref/ref.v || { echo "missing reference"; exit 1; }
	@rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in
	@cp $(call unit_dir,$(PNR_TOP))/ref/ref.v $(call unit_dir,$(PNR_TOP))/ref/ref.v.boxes $(EQ_DIR)/in/
	@cp $(EQ_SOURCE) $(EQ_DIR)/in/net.v
	@cp -r $(call unit_dir,$(PNR_TOP))/stages $(EQ_DIR)/in/st

eqcheck: eqcheck-inputs
	$(file >$(EQ_DIR)/job.yaml,$(EQ_JOB))
	@cd $(EQ_DIR) && eqcheck --config job.yaml > run.log 2>&1 || { grep Verdict run.log; exit 1; }
	@grep Verdict $(EQ_DIR)/run.log | sed 's/.*Verdict/Verdict/'

# GATE-LEVEL CHECKS
# A netlist of the whole design in the simulator, four-state from unknown values,
# with the kit's cell models, no specify paths and the register-file model.
# gls-smoke runs one top-level cocotb test against it, gls-reset the reset check
# of syn/els_gls_reset_tb.sv. GLS_FROM=routed (the default) takes the netlist
# that make pnr left, GLS_FROM=synth the one of make synth.
GLS_FROM ?= routed
GLS_DIR = $(BUILD)/gls/$(GLS_FROM)
GLS_NETLIST ?= $(if $(filter synth,$(GLS_FROM)),$(SYNTH_DIR)/$(TOP).v,\
  $(BUILD)/pnr/$(TOP)/results/asap7/$(TOP)/base/6_final.v)
GLS_TEST ?= top_smoke
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS := $(sort $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GLS_CELL_DIR)/empty.v \
  $(ROOT)/dv/macros/fakeregfile_128x64.v
GLS_SIM_ARGS := -nospecify --timescale 1ns/1ps

.PHONY: gls gls-files gls-smoke gls-reset
gls-files:
	@test -s $(GLS_NETLIST) || { echo "missing netlist $(GLS_NETLIST)"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@printf -- '-v %s\n' $(GLS_CELLS) > $(GLS_DIR)/netlist.f
	@echo $(GLS_NETLIST) >> $(GLS_DIR)/netlist.f

gls-smoke: gls-files
	@mkdir -p $(GLS_DIR)/$(GLS_TEST)
	@if PYTHONPATH=$(ROOT)/$($(GLS_TEST)_PYPATH) $(SIM_RUN) $(GLS_DIR)/$(GLS_TEST) $(TOP) \
	  $($(GLS_TEST)_MODULE) $(GLS_DIR)/netlist.f $(SEED) $(GLS_SIM_ARGS) > $(GLS_DIR)/$(GLS_TEST).log 2>&1; \
	  then echo "== gls $(GLS_TEST): pass"; else echo "== gls $(GLS_TEST): fail"; \
	  grep -E "^(PASS|FAIL) |failed|no test ran" $(GLS_DIR)/$(GLS_TEST).log; exit 1; fi

gls-reset: gls-files
	@cd $(GLS_DIR) && poppy sim -F $(GLS_DIR)/netlist.f $(ROOT)/syn/els_gls_reset_tb.sv \
	  --top els_gls_reset_tb $(GLS_SIM_ARGS) > $(GLS_DIR)/reset.log 2>&1 \
	  || { tail -20 $(GLS_DIR)/reset.log; echo "== gls reset: fail"; exit 1; }
	@grep -q "every control output known" $(GLS_DIR)/reset.log \
	  || { tail -20 $(GLS_DIR)/reset.log; echo "== gls reset: fail"; exit 1; }
	@echo "== gls reset: pass"

gls: gls-reset gls-smoke
