# Layout of the units of lnt_top, one at a time: synthesis of the unit, the
# layout flow to a routed design, the summary of its reports and the
# equivalence of the routed netlist to the RTL. Included by the top Makefile.

PNR_DIR := syn/pnr
PNR_BUILD = $(BUILD)/pnr

# Units laid out, each under 40,000 cells after synthesis
PNR_UNITS ?= lnt_smp_in lnt_meas lnt_regs lnt_dma lnt_loop

# Units that have the sample clock
PNR_SAMPLE_UNITS := lnt_smp_in

PNR_CORES ?= 2
PNR_SYNTH_THREADS ?= 2

pnr_empty :=
pnr_space := $(pnr_empty) $(pnr_empty)

pnr_clocks = clk_core $(if $(filter $(1),$(PNR_SAMPLE_UNITS)),clk_smp)

# Variables of the flow for UNIT
pnr_flow_vars = DESIGN_CONFIG=$(abspath $(PNR_DIR)/config.mk) PNR_DIR=$(abspath $(PNR_DIR)) \
  PNR_UNIT=$(1) PNR_NETLIST=$(abspath $(PNR_BUILD)/$(1)/synth/$(1).v) \
  PNR_SDC=$(abspath $(PNR_BUILD)/$(1)/$(1).sdc) WORK_HOME=$(abspath $(PNR_BUILD)/$(1)/flow) \
  NUM_CORES=$(PNR_CORES)

# Every step of a unit runs even when an earlier one failed, and leaves its
# exit code in a status file for the summary, which fails the run
$(PNR_BUILD)/%/unit.done: FORCE
	@rm -rf $(PNR_BUILD)/$*
	@mkdir -p $(PNR_BUILD)/$*/synth
	@sed -e 's/@SAMPLE_CLOCK@/$(if $(filter $*,$(PNR_SAMPLE_UNITS)),1,0)/' $(PNR_DIR)/unit.sdc.in \
	  > $(PNR_BUILD)/$*/$*.sdc
	@echo "synthesis: $*"
	@rc=0; $(call synth_unit_run,$*,$(PNR_BUILD)/$*/$*.sdc,$(PNR_BUILD)/$*/synth,$(PNR_SYNTH_THREADS)) \
	  > $(PNR_BUILD)/$*/synth/synth.log 2>&1 || rc=$$?; \
	$(call synth_summary,$(PNR_BUILD)/$*/synth,$$rc,$*) > $(PNR_BUILD)/$*/synth/summary.log 2>&1 || rc=$$?; \
	echo $$rc > $(PNR_BUILD)/$*/synth.status
	@echo "layout: $*"
	@rc=0; start=$$(date +%s); \
	$(pnr_flow_exe) $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile $(call pnr_flow_vars,$*) finish \
	  > $(PNR_BUILD)/$*/flow.log 2>&1 || rc=$$?; \
	echo $$(( $$(date +%s) - start )) > $(PNR_BUILD)/$*/layout.seconds; \
	echo $$rc > $(PNR_BUILD)/$*/flow.status
	@echo "equivalence: $*"
	@$(call equiv_run,$*,$(PNR_BUILD)/$*/flow/results/asap7/$*/base/6_final.v,$(PNR_BUILD)/$*/synth,\
	  $(PNR_BUILD)/$*/equiv,$(call pnr_clocks,$*)) > $(PNR_BUILD)/$*/equiv.log 2>&1 || true
	@touch $@

# One layout at a time, in the order of the list
pnr:
	@$(MAKE) --no-print-directory -j1 $(PNR_UNITS:%=$(PNR_BUILD)/%/unit.done)
	@$(PYTHON) $(PNR_DIR)/pnr_summary.py $(PNR_BUILD) $(foreach unit,$(PNR_UNITS),$(unit):$(subst $(pnr_space),+,$(call pnr_clocks,$(unit))))
