# Equivalence (eqcheck) of the routed unit netlists against their RTL

EQ_OUT    ?= build/eq
EQ_UNITS  ?= $(PNR_UNITS)
EQ_BUDGET ?= 1800

.PHONY: equiv

# The stages come from a second synthesis run, whose netlist must equal the
# one that was laid out
equiv:
	@failed=0; for unit in $(EQ_UNITS); do \
	  $(MAKE) --no-print-directory synth-units SYN_UNITS=$$unit SYN_STAGES=1 \
	    SYN_OUT=$(EQ_OUT)/syn > /dev/null || { echo "$$unit: synthesis failed"; failed=1; continue; }; \
	  if ! cmp -s <(grep -v 'generated-by\|sha256' $(EQ_OUT)/syn/units/$$unit/netlist.v) \
	      <(grep -v 'generated-by\|sha256' $(SYN_OUT)/units/$$unit/netlist.v); then \
	    echo "$$unit: the new netlist differs from the one laid out"; failed=1; continue; \
	  fi; \
	  tools/equiv.sh $$unit $(EQ_OUT)/syn/units/$$unit $(PNR_OUT)/$$unit $(EQ_OUT)/$$unit \
	    "$(SYN_LIBS)" "$(SYN_MACRO_LIBS)" $(EQ_BUDGET) || failed=1; \
	done; exit $$failed
