BUILD ?= build

# Builds checked by lint and elab, each TOP or TOP:PARAM=VALUE,PARAM=VALUE
BUILDS ?= ldg_top ldg_top:LANES=1 ldg_top:LANES=8,VCS=8,RX_FRAMES=2,TX_FRAMES=8 \
	ldg_top:LANES=3,VCS=1,RX_FRAMES=16,TX_FRAMES=2 ldg_top:LANES=1,VCS=8,RX_FRAMES=16,TX_FRAMES=8 \
	ldg_top:LANES=5,VCS=5,RX_FRAMES=9,TX_FRAMES=6 ldg_top:LANES=7,VCS=7,RX_FRAMES=3,TX_FRAMES=2
LINT_BUILDS ?= $(BUILDS)
ELAB_BUILDS ?= $(BUILDS)
TESTS ?= dv/tests.list

JOBS ?= $(shell nproc)

# Synthesis and timing, outside CI: SYNTH_PARAMS=LANES=8,VCS=8 picks another build
comma := ,
SYNTH_PARAMS ?=
SYNTH_WORK ?= $(BUILD)/syn$(if $(SYNTH_PARAMS),_$(subst $(comma),_,$(subst =,,$(SYNTH_PARAMS))))
FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=syn/config.mk \
	WORK_HOME=$(abspath $(SYNTH_WORK)) SYNTH_PARAMS=$(SYNTH_PARAMS)

.PHONY: lint test elab coverage formal mutants model synth timing gls pnr clean

# Each build is checked on its own job
lint:
	@printf '%s\n' $(LINT_BUILDS) | xargs -P $(JOBS) -n 1 scripts/lint.sh

test:
	python3 scripts/check_regs.py
	rm -rf $(BUILD)/coverage
	python3 scripts/run_tests.py $(TESTS) --build-dir $(BUILD) -j $(JOBS) --coverage-dir $(BUILD)/coverage

# Lines and branches of the RTL reached by the last make test
coverage:
	python3 scripts/coverage.py $(BUILD)/coverage

elab:
	@printf '%s\n' $(ELAB_BUILDS) | xargs -P $(JOBS) -n 1 scripts/elab.sh $(BUILD)/elab

formal:
	@ls dv/formal/*.sby | xargs -P $(JOBS) -n 1 scripts/formal.sh $(BUILD)/formal

mutants:
	python3 scripts/mutants.py run

model:
	model/run.sh

synth:
	TMPDIR=/tmp $(FLOW) synth

timing:
	python3 scripts/timing.py $(SYNTH_WORK) "$(SYNTH_PARAMS)"

# Netlist test of the LANES=1, VCS=1 build in Icarus, outside CI. GLS_NETLIST
# picks another netlist of that build, such as the routed one.
GLS_SYNTH_RESULTS = $(BUILD)/syn_LANES1_VCS1/results/ihp-sg13g2/ldg/base
GLS_NETLIST ?= $(firstword $(wildcard $(GLS_SYNTH_RESULTS)/1_synth.v $(GLS_SYNTH_RESULTS)/1_2_yosys.v))
GLS_WORK = $(BUILD)/gls
STDCELL_VERILOG = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog

# The cell models' path delays are not read, so Icarus says sorry for each one
gls:
	@test -n "$(GLS_NETLIST)" -a -f "$(GLS_NETLIST)" || \
		{ echo "gls: no netlist, run make synth SYNTH_PARAMS=LANES=1,VCS=1 or set GLS_NETLIST"; exit 1; }
	@mkdir -p $(GLS_WORK)
	@echo "gls: compiling $(GLS_NETLIST)"
	@iverilog -g2012 -gno-specify -DLDG_GLS_NETLIST -s ldg_gls_tb -o $(GLS_WORK)/sim \
		-f dv/gls/ldg_gls.f -f rtl/sram_models.f $(GLS_NETLIST) \
		$(STDCELL_VERILOG)/sg13g2_stdcell.v $(STDCELL_VERILOG)/sg13g2_udp.v 2> $(GLS_WORK)/compile.log; \
		status=$$?; grep -v 'ifnone with an edge-sensitive path' $(GLS_WORK)/compile.log; exit $$status
	vvp -n $(GLS_WORK)/sim

# Layout at the reduced size, outside CI
PNR_PARAMS ?= LANES=1,VCS=1
PNR_WORK ?= $(BUILD)/pnr_$(subst $(comma),_,$(subst =,,$(PNR_PARAMS)))
PNR_STAGE ?= finish

pnr:
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=syn/config.mk \
		WORK_HOME=$(abspath $(PNR_WORK)) SYNTH_PARAMS=$(PNR_PARAMS) NUM_CORES=$(JOBS) $(PNR_STAGE)
	python3 scripts/pnr_check.py $(PNR_WORK)
	$(MAKE) gls GLS_NETLIST=$(PNR_WORK)/results/ihp-sg13g2/ldg/base/6_final.v

clean:
	rm -rf $(BUILD)
