# Layout (laypnr on the stock OpenROAD-flow-scripts) of unit tops, one at a time

PNR_OUT    ?= build/pnr
PNR_UNITS  ?= cpg_acq cpg_corr
PNR_CORES  ?= 3
PNR_EXE    ?= /usr/local/bin/laypnr
PNR_CONFIG  = $(abspath syn/config.mk)

# Floorplan utilization of the units that hold macros; the macros' halos and
# channels need room beyond their own area
PNR_UTIL_cpg_acq  ?= 50
PNR_UTIL_cpg_corr ?= 45
PNR_UTIL_cpg_pred ?= 30
PNR_UTIL_cpg_loop ?= 35

# Macro halo in um where two macros' pin edges would face each other across a
# crowded channel
PNR_HALO_cpg_pred ?= 4 4
PNR_HALO_cpg_loop ?= 4 4

# Bound on the spread of the Gray-coded FIFO pointers (one core period, ps)
PNR_GRAY_SKEW_cpg_fe ?= 2780

# One unit: $(call pnr_one,unit). Each call redoes every stage of the flow.
define pnr_one
mkdir -p $(PNR_OUT)/$(1); \
echo "== layout of $(1)"; \
if [ ! -s $(SYN_OUT)/units/$(1)/netlist.v ]; then \
  echo "$(SYN_OUT)/units/$(1)/netlist.v is missing, run make synth-units first" > $(PNR_OUT)/$(1)/flow.log; \
  echo 1 > $(PNR_OUT)/$(1)/status; \
else \
  start=$$(date +%s); \
  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
    OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) WORK_HOME=$(abspath $(PNR_OUT)/$(1)) \
    DESIGN_NAME=$(1) SYNTH_NETLIST_FILES=$(abspath $(SYN_OUT)/units/$(1)/netlist.v) \
    $(if $(PNR_UTIL_$(1)),CORE_UTILIZATION=$(PNR_UTIL_$(1))) \
    $(if $(PNR_HALO_$(1)),MACRO_PLACE_HALO="$(PNR_HALO_$(1))") \
    $(if $(PNR_GRAY_SKEW_$(1)),GRAY_SKEW_MAX=$(PNR_GRAY_SKEW_$(1))) \
    finish > $(PNR_OUT)/$(1)/flow.log 2>&1; \
  echo $$? > $(PNR_OUT)/$(1)/status; \
  echo $$(( $$(date +%s) - start )) > $(PNR_OUT)/$(1)/seconds; \
fi
endef

.PHONY: pnr pnr-report

pnr:
	@$(foreach u,$(PNR_UNITS),$(call pnr_one,$(u));)
	@$(MAKE) --no-print-directory pnr-report

pnr-report:
	@$(PYTHON) syn/pnr_report.py --out $(PNR_OUT) $(PNR_UNITS)

pnr-%:
	@$(call pnr_one,$*)
	@$(MAKE) --no-print-directory pnr-report PNR_UNITS=$*
