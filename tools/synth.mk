# Synthesis (gatesyn) of the unit tops and the two builds at the ASAP7 slow corner

SYN_OUT        ?= build/syn
SYN_THREADS    ?= 2
SYN_SDC        ?= syn/cpg.sdc
SYN_UNITS      ?= cpg_bus cpg_fe cpg_time cpg_pred cpg_gen cpg_corr cpg_loop cpg_chan \
                  cpg_meas cpg_acq
SYN_UNIT_L5    ?= 1
SYN_PATHS      ?= 5
SYN_MACRO_BITS ?= 4096
SYN_EFFORT     ?= medium
SYN_STAGES     ?= 0

# Units read their top's file and take the other modules from the rtl folder.
# The builds read their file lists exactly, unless SYN_TOP_FROM_RTL is 1.
SYN_TOP_FROM_RTL ?= 0

SYN_PLATFORM   ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR     = $(SYN_PLATFORM)/lib/NLDM
SYN_LIBS       ?= $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_LEFS       ?= $(SYN_PLATFORM)/lef/asap7_tech_1x_201209.lef \
                  $(SYN_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef
SYN_DONT_USE   ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYN_RUN = gatesyn tools/synth.tcl threads=$(SYN_THREADS) effort=$(SYN_EFFORT) sdc=$(SYN_SDC) \
          paths=$(SYN_PATHS) macro_bits=$(SYN_MACRO_BITS) libs="$(SYN_LIBS)" lefs="$(SYN_LEFS)" \
          dont_use="$(SYN_DONT_USE)" stages=$(SYN_STAGES)

SYN_HEADER = top\tstatus\tcells\tregisters\tarea_um2\tmacros\tslack_ps\tslack_ideal_ps\ttns_ideal_ps\tlatest_start\tlatest_end

# One run: $(call syn_one,top,folder,extra arguments)
# The log keeps every message; macros.txt lists the arrays left as black boxes.
define syn_one
mkdir -p $(2); \
echo "== synthesis of $(1)"; \
if [ -z "$(FLOW_HOME)" ] || [ ! -d "$(SYN_LIB_DIR)" ]; then \
  printf '%s\tnot run\t-\t-\t-\t-\t-\t-\t-\t-\tASAP7 libraries not found (FLOW_HOME)\n' $(1) > $(2)/summary.tsv; \
elif ! command -v gatesyn >/dev/null; then \
  printf '%s\tnot run\t-\t-\t-\t-\t-\t-\t-\t-\tgatesyn not on PATH\n' $(1) > $(2)/summary.tsv; \
else \
  rm -f $(2)/summary.tsv $(2)/macros.txt; \
  $(SYN_RUN) top=$(1) out=$(2) $(3) > $(2)/synth.log 2>&1; \
  status=$$?; \
  grep 'SV-071' $(2)/synth.log | sed 's/^.* \(cpg_ram_[a-z0-9_]*\) stands for /\1 /' >> $(2)/macros.txt; \
  if [ ! -s $(2)/summary.tsv ]; then \
    printf '%s\tfailed\t-\t-\t-\t-\t-\t-\t-\t-\texit %s, see %s\n' $(1) $$status $(2)/synth.log > $(2)/summary.tsv; \
  elif [ $$status -ne 0 ] && grep -q "	ok	" $(2)/summary.tsv; then \
    printf '%s\tfailed\t-\t-\t-\t-\t-\t-\t-\t-\texit %s after the reports, see %s\n' $(1) $$status $(2)/synth.log > $(2)/summary.tsv; \
  fi; \
  $(call syn_estimate,$(2)); \
  error=$$(grep '^ERROR' $(2)/synth.log | grep -v 'FLOW-001' | head -1); \
  if [ -n "$$error" ]; then \
    echo "$$error"; \
    awk -F'\t' -v OFS='\t' -v error="$$error" '$$2 != "ok" { $$11 = error } 1' \
      $(2)/summary.tsv > $(2)/summary.tmp && mv $(2)/summary.tmp $(2)/summary.tsv; \
  fi; \
fi
endef

# Slack and latest path by the layout estimate (FLOW-040, FLOW-046) into the summary
define syn_estimate
slack=$$(sed -n -e 's/.*\[FLOW-040\].* is met with \([0-9.]*\) ps.*/\1/p' \
  -e 's/.*\[FLOW-040\].* is missed by \([0-9.]*\) ps.*/-\1/p' $(1)/synth.log | head -1); \
path=$$(sed -n 's/.*\[FLOW-046\] the latest path runs from \([^ ]*\) to \([^ ;,]*\).*/\1\t\2/p' \
  $(1)/synth.log | head -1); \
awk -F'\t' -v OFS='\t' -v slack="$${slack:--}" -v path="$$path" \
  '$$2 == "ok" { $$7 = slack; if (path != "") { split(path, p, "\t"); $$10 = p[1]; $$11 = p[2] } } 1' \
  $(1)/summary.tsv > $(1)/summary.tmp && mv $(1)/summary.tmp $(1)/summary.tsv
endef

# Table of the runs, failing when any run did not finish
define syn_table
{ printf '$(SYN_HEADER)\n'; cat $(addsuffix /summary.tsv,$(1)); } > $(2); \
column -t -s "$$(printf '\t')" $(2); \
failed=$$(awk -F'\t' 'NR > 1 && $$2 != "ok"' $(2) | wc -l); \
if [ $$failed -ne 0 ]; then echo "$$failed of $(words $(1)) runs did not finish"; exit 1; fi
endef

SYN_TOPS       = cpg_top_l1:rtl/cpg_l1.f cpg_top_l1l5:rtl/cpg_l1l5.f
syn_top_name  = $(word 1,$(subst :, ,$(1)))
syn_top_dir   = $(SYN_OUT)/top/$(call syn_top_name,$(1))
syn_top_list  = $(if $(filter 1,$(SYN_TOP_FROM_RTL)),,list=$(SYN_OUT)/top/$(word 2,$(subst :, ,$(1))))

SYN_UNIT_DIRS  = $(addprefix $(SYN_OUT)/units/,$(SYN_UNITS))
SYN_TOP_DIRS   = $(foreach b,$(SYN_TOPS),$(call syn_top_dir,$(b)))

.PHONY: synth synth-units

# The RTL is copied first, so edits made during a run don't reach it
synth-units:
	@rm -rf $(SYN_OUT)/units/rtl && mkdir -p $(SYN_OUT)/units && cp -r rtl $(SYN_OUT)/units/rtl
	@$(foreach u,$(SYN_UNITS),$(call syn_one,$(u),$(SYN_OUT)/units/$(u),\
	  rtl=$(SYN_OUT)/units/rtl params=L5_EN=$(SYN_UNIT_L5));)
	@$(call syn_table,$(SYN_UNIT_DIRS),$(SYN_OUT)/units/summary.tsv)

synth:
	@rm -rf $(SYN_OUT)/top/rtl && mkdir -p $(SYN_OUT)/top && cp -r rtl $(SYN_OUT)/top/rtl
	@$(foreach b,$(SYN_TOPS),$(call syn_one,$(call syn_top_name,$(b)),$(call syn_top_dir,$(b)),\
	  rtl=$(SYN_OUT)/top/rtl $(call syn_top_list,$(b)));)
	@$(call syn_table,$(SYN_TOP_DIRS),$(SYN_OUT)/top/summary.tsv)

# Netlist checks (Poppy) of the builds that make synth left in SYN_OUT
#
# Each build's netlist runs the smoke test of tb_top with the platform's cell
# models, its black-boxed arrays simulated by the RAM wrappers of the copy of
# the RTL that was synthesized (parameters from gatesyn ref, since the log
# shows only 20 SV-071 notes), and tb_reset_x,
# which starts from x and expects every control output known after reset. The
# bound checkers are left out, since the modules they bind to are flattened.
# Not part of make ci.
SYN_CELL_MODELS ?= $(wildcard $(SYN_PLATFORM)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
                   $(SYN_PLATFORM)/verilog/stdcell/empty.v
SYN_NETLIST_SIM  = poppy sim --timescale 1ns/1ps -nospecify
SYN_SMOKE_ARGS_cpg_top_l1   = --seed 1 +test=smoke +reset_sync_edges=2 \
                              --two-state=random:11 --two-state-module cpg_top_l1
SYN_SMOKE_ARGS_cpg_top_l1l5 = --seed 2 +test=smoke +reset_sync_edges=2 \
                              --two-state=random:12 --two-state-module cpg_top_l1l5
SYN_DEFINE_cpg_top_l1l5     = +define+CPG_L1L5

# One run: $(call syn_sim_one,top,name,tb top,arguments)
define syn_sim_one
dir=$(SYN_OUT)/top/$(1)/sim; \
$(SYN_NETLIST_SIM) -F $$dir/netlist.f --top $(3) $(4) > $$dir/$(2).log 2>&1; \
status=$$?; \
if [ $$status -eq 0 ] && grep -q '^RESULT: PASS' $$dir/$(2).log && \
   ! grep -Eq '^(ERROR|FATAL):|^RESULT: FAIL' $$dir/$(2).log; then result=PASS; else result=FAIL; fi; \
printf '%s\t%s\t%s\t%s\n' $$result $(1) $(2) $$dir/$(2).log >> $$dir/checks.tsv
endef

.PHONY: synth-netlist-check
synth-netlist-check:
	@$(foreach b,$(SYN_TOPS),\
	  top=$(call syn_top_name,$(b)); dir=$(SYN_OUT)/top/$$top; \
	  rm -rf $$dir/sim; mkdir -p $$dir/sim; \
	  if [ ! -s $$dir/netlist.v ]; then \
	    printf 'FAIL\t%s\tnetlist\t%s is missing, run make synth\n' $$top $$dir/netlist.v \
	      >> $$dir/sim/checks.tsv; \
	  else \
	    rtl=$(CURDIR)/$(SYN_OUT)/top/rtl; \
	    sources=$$(sed -n 's/^\([a-z_0-9]*\.v\)$$/\1/p' $$rtl/$(notdir $(word 2,$(subst :, ,$(b)))) | \
	      grep -v '^cpg_ram_sp.v$$\|^cpg_ram_1r1w.v$$' | sed "s|^|$$rtl/|"); \
	    gatesyn ref --top $$top -I $$rtl --blackbox cpg_ram_sp_macro --blackbox cpg_ram_1r1w_macro \
	      --boxes-by-parameters --ignore-assertions -o $$dir/sim/ref.v \
	      --findings $$dir/sim/ref_findings.txt $$sources $$dir/ram/*.v > $$dir/sim/ref.log 2>&1; \
	    python3 tools/netlist_macros.py $$dir/macros.txt $$rtl $$dir/sim/macros.v \
	      $$dir/sim/ref.v.boxes && \
	    { echo "$(SYN_DEFINE_$(call syn_top_name,$(b)))"; echo "+incdir+$$rtl"; \
	      echo $(CURDIR)/$$dir/netlist.v; echo $(CURDIR)/$$dir/sim/macros.v; \
	      echo $$rtl/cpg_ram_sp.v; echo $$rtl/cpg_ram_1r1w.v; \
	      for f in $(SYN_CELL_MODELS); do echo $$f; done; \
	      for f in dv/tb/cpg_tb_axil_master.sv dv/tb/cpg_tb_axi_mem.sv dv/tb/cpg_tb_band.sv \
	               dv/tb/tb_top.sv dv/tb/tb_reset_x.sv; do echo $(CURDIR)/$$f; done; \
	    } > $$dir/sim/netlist.f; \
	    echo "== netlist simulation of $$top"; \
	    $(call syn_sim_one,$(call syn_top_name,$(b)),smoke,tb_top,$(SYN_SMOKE_ARGS_$(call syn_top_name,$(b)))); \
	    $(call syn_sim_one,$(call syn_top_name,$(b)),reset_x,tb_reset_x,--seed 1); \
	  fi;)
	@cat $(foreach b,$(SYN_TOPS),$(SYN_OUT)/top/$(call syn_top_name,$(b))/sim/checks.tsv) \
	  > $(SYN_OUT)/top/netlist_checks.tsv
	@column -t -s "$$(printf '\t')" $(SYN_OUT)/top/netlist_checks.tsv
	@failed=$$(grep -vc '^PASS' $(SYN_OUT)/top/netlist_checks.tsv); \
	if [ $$failed -ne 0 ]; then echo "$$failed netlist checks failed"; exit 1; fi

# Equivalence (eqcheck) of each unit's netlist with its RTL, after
# make synth-units SYN_STAGES=1. The reference is written from the same copy of
# the RTL and the same RAM stand-in, so the black-boxed arrays are compared at
# their pins. Only exit 0 passes. Not part of make ci.
SYN_EQ_WALL ?= 1200
SYN_EQ_OUT   = $(SYN_OUT)/eqcheck

define syn_eq_one
job=$(SYN_EQ_OUT)/$(1); unit=$(SYN_OUT)/units/$(1); \
rm -rf $$job; mkdir -p $$job/in; \
echo "== equivalence of $(1)"; \
if [ ! -s $$unit/netlist.v ] || [ ! -d $$unit/stages ]; then \
  printf 'FAIL\t%s\tno netlist or stages in %s, run make synth-units SYN_STAGES=1\n' $(1) $$unit \
    >> $(SYN_EQ_OUT)/summary.tsv; \
else \
  rtl=$(SYN_OUT)/units/rtl; \
  gatesyn ref --top $(1) -G L5_EN=$(SYN_UNIT_L5) -I $$rtl -y $$rtl --blackbox cpg_ram_sp_macro \
    --blackbox cpg_ram_1r1w_macro --boxes-by-parameters --ignore-assertions -o $$job/in/ref.v \
    --findings $$job/in/findings.txt $$rtl/$(1).v $$unit/ram/*.v > $$job/ref.log 2>&1; \
  cp $$unit/netlist.v $$job/in/net.v; cp -r $$unit/stages $$job/in/stages; \
  clocks="'clk'"; rule=""; \
  if grep -q '^ *input fe_clk;' $$job/in/net.v; then clocks="'clk', 'fe_clk'"; rule="control_rule: off"; fi; \
  { echo "input_paths:"; \
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
    echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
    echo "verilog_design1_top: '$(1)'"; \
    echo "verilog_design2_top: '$(1)'"; \
    echo "liberty_files: [$(foreach l,$(SYN_LIBS),'$(l)',)]" | sed 's/,]/]/'; \
    echo "mode: replace"; \
    echo "golden_x: free"; \
    echo "coarse_cells: true"; \
    echo "clock: [$$clocks]"; \
    if [ -n "$$rule" ]; then echo "$$rule"; fi; \
    echo "hints: ['in/stages']"; \
    echo "report_json: 'report.json'"; \
    echo "log_file: 'eqcheck.log'"; \
    echo "budget_wall_s: $(SYN_EQ_WALL)"; \
  } > $$job/job.yaml; \
  ( cd $$job && eqcheck --config job.yaml > run.log 2>&1 ); status=$$?; \
  verdict=$$(grep -o 'Verdict: .*' $$job/run.log | tail -1 | cut -c1-150); \
  if [ $$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
  printf '%s\t%s\texit %s\t%s\n' $$result $(1) $$status "$$verdict" >> $(SYN_EQ_OUT)/summary.tsv; \
fi
endef

.PHONY: synth-eqcheck
synth-eqcheck:
	@mkdir -p $(SYN_EQ_OUT); rm -f $(SYN_EQ_OUT)/summary.tsv
	@$(foreach u,$(SYN_UNITS),$(call syn_eq_one,$(u));)
	@cat $(SYN_EQ_OUT)/summary.tsv
	@failed=$$(grep -vc '^PASS' $(SYN_EQ_OUT)/summary.tsv); \
	if [ $$failed -ne 0 ]; then echo "$$failed of $(words $(SYN_UNITS)) units not proved"; exit 1; fi
