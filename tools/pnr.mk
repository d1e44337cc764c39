PNR_TOP = stg_top_reduced
PNR_OUT = build/pnr
PNR_THREADS ?= $(shell nproc)
PNR_SOURCES = -f rtl/stg.f -f rtl/stg_macros.f syn/stg_top_reduced.sv
PNR_NETLIST = $(PNR_OUT)/synth/$(PNR_TOP).v
PNR_RESULTS = $(PNR_OUT)/flow/results/asap7/stg/base
PNR_REPORTS = $(PNR_OUT)/flow/reports/asap7/stg/base
PNR_HOOK_CTS = $(abspath tools/hooks/ports_follow_tree.tcl)

ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_CELL_MODELS = $(foreach group,AO_RVT_TT_201020 INVBUF_RVT_TT_201020 OA_RVT_TT_201020 \
                      SEQ_RVT_TT_220101 SIMPLE_RVT_TT_201020,\
                      $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_$(group).v) \
                    $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
PNR_MACROS = $(shell sed -n 's/^ *\(fakeram7_[0-9x]*\) u_macro.*/\1/p' rtl/lib/stg_ram_tile.sv | sort -u)
PNR_SLOW_LIBS = $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                  SIMPLE_RVT_SS_nldm_211120.lib.gz,$(ASAP7_LIB_DIR)/asap7sc7p5t_$(group)) \
                $(foreach macro,$(PNR_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)

# Macros stay even where synthesis finds their outputs unused (the flush counters of a build
# without flush events), so that the equivalence check can pair every macro of the reference.
PNR_SYNTH_CMD = gatesyn --top $(PNR_TOP) $(addprefix --lib ,$(PNR_SLOW_LIBS)) \
  --sdc syn/constraints.sdc --same-polarity --keep-macros --threads $(PNR_THREADS) \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  -D STG_ASAP7_MACROS --stat $(PNR_OUT)/synth/cells.rpt --stages $(PNR_OUT)/synth/stages \
  -o $(PNR_NETLIST) $(PNR_SOURCES)

PNR_REF_CMD = gatesyn ref --top $(PNR_TOP) $(addprefix --lib ,$(PNR_SLOW_LIBS)) \
  -D STG_ASAP7_MACROS --findings $(PNR_OUT)/synth/ref.found -o $(PNR_OUT)/synth/ref.v $(PNR_SOURCES)

PNR_SIM_CMD = poppy sim --threads $(PNR_THREADS) --top tb --seed 1 -nospecify $(PNR_NETLIST) \
  $(ASAP7_CELL_MODELS)

.PHONY: pnr-synth pnr-layout pnr-equivalence pnr-reset-check pnr-top-test

pnr-synth: full-design
	@rm -rf $(PNR_OUT)/synth && mkdir -p $(PNR_OUT)/synth
	@echo "synthesis of $(PNR_TOP)"
	@$(PNR_SYNTH_CMD) > $(PNR_OUT)/synth/synth.log 2>&1 || { tail -20 $(PNR_OUT)/synth/synth.log; exit 1; }
	@grep -E 'FLOW-04[0-2]' $(PNR_OUT)/synth/synth.log
	@if grep -E 'SDC-[0-9]+' $(PNR_OUT)/synth/synth.log; then \
	  echo "synthesis passed over a constraint line"; exit 1; fi
	@$(PNR_REF_CMD) > $(PNR_OUT)/synth/ref.log 2>&1 || { tail -20 $(PNR_OUT)/synth/ref.log; exit 1; }

pnr-layout:
	@echo "place and route of $(PNR_TOP)"
	@rm -rf $(PNR_OUT)/flow
	@NUM_CORES=$(PNR_THREADS) OPENROAD_EXE=$$(command -v laypnr) PRE_CTS_TCL=$(PNR_HOOK_CTS) \
	  bash syn/pnr.sh $(PNR_NETLIST) $(PNR_OUT)/flow > $(PNR_OUT)/layout.log 2>&1 \
	  || { tail -30 $(PNR_OUT)/layout.log; exit 1; }
	@cat $(PNR_REPORTS)/signoff.txt

# Only exit status 0 is a proof; 1 is a difference and 2 no answer within the budget. The routed
# netlist is proved against the synthesized one register by register, then against the RTL.
pnr-equivalence:
	@echo "equivalence of the routed netlist, the synthesized netlist and the RTL"
	@rm -rf $(PNR_OUT)/eq $(PNR_OUT)/eq_netlist && mkdir -p $(PNR_OUT)/eq/in $(PNR_OUT)/eq_netlist/in
	@cp $(PNR_NETLIST) $(PNR_OUT)/eq_netlist/in/synth.v
	@cp $(PNR_RESULTS)/6_final.v $(PNR_OUT)/eq_netlist/in/routed.v
	@bash tools/eqcheck_job.sh netlist $(PNR_TOP) in/synth.v in/routed.v - $(PNR_SLOW_LIBS) \
	  > $(PNR_OUT)/eq_netlist/job.yaml
	@cp $(PNR_OUT)/synth/ref.v $(PNR_OUT)/synth/ref.v.boxes $(PNR_OUT)/eq/in/
	@cp $(PNR_RESULTS)/6_final.v $(PNR_OUT)/eq/in/routed.v
	@cp -r $(PNR_OUT)/synth/stages $(PNR_OUT)/eq/in/stages
	@bash tools/eqcheck_job.sh rtl $(PNR_TOP) in/ref.v in/routed.v in/stages $(PNR_SLOW_LIBS) \
	  > $(PNR_OUT)/eq/job.yaml
	@status=0; \
	for folder in eq_netlist eq; do \
	  (cd $(PNR_OUT)/$$folder && eqcheck --config job.yaml > run.log 2>&1) || status=1; \
	  grep -a 'Verdict' $(PNR_OUT)/$$folder/run.log | tail -1 | cut -c1-160; \
	done; \
	exit $$status

pnr-reset-check:
	@echo "reset from x on the synthesized netlist"
	@mkdir -p $(PNR_OUT)/sim
	@$(PNR_SIM_CMD) -f dv/netlist/reset.f > $(PNR_OUT)/sim/reset.log 2>&1; status=$$?; \
	  tail -1 $(PNR_OUT)/sim/reset.log; \
	  [ $$status -eq 0 ] && [ "$$(tail -1 $(PNR_OUT)/sim/reset.log)" = "TEST PASSED" ]

pnr-top-test:
	@mkdir -p $(PNR_OUT)/sim/top
	@status=0; \
	for test in one_port_one_stream rx_one_port rp_short_period; do \
	  echo "top-level test $$test on the synthesized netlist"; \
	  log=$(PNR_OUT)/sim/top_$$test.log; \
	  $(PNR_SIM_CMD) -f dv/netlist/top.f +test=$$test +out=$(PNR_OUT)/sim/top > $$log 2>&1 \
	    && [ "$$(tail -1 $$log)" = "TEST PASSED" ] || status=1; \
	  tail -1 $$log; \
	done; \
	exit $$status
