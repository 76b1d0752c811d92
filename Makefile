BUILD ?= build

# Builds checked by lint and elab, each TOP or TOP:PARAM=VALUE,PARAM=VALUE
BUILDS ?= ldg_top ldg_top:LANES=1 ldg_top:LANES=8,VCS=8,RX_FRAMES=2,TX_FRAMES=8 \
	ldg_top:LANES=3,VCS=1,RX_FRAMES=16,TX_FRAMES=2 ldg_top:LANES=1,VCS=8,RX_FRAMES=16,TX_FRAMES=8
LINT_BUILDS ?= $(BUILDS)
ELAB_BUILDS ?= $(BUILDS)
TESTS ?= dv/tests.list

RTL_LISTS := -f rtl/ldg.f -f rtl/sram_models.f

# Split TOP:P=V,P=V into the top and its parameters
top_of = $(firstword $(subst :, ,$(1)))
params_of = $(subst $(comma), ,$(word 2,$(subst :, ,$(1))))
comma := ,

.PHONY: lint test elab mutants model synth clean

lint:
	@$(foreach b,$(LINT_BUILDS),\
	echo "lint $(b)" && \
	verilator --lint-only --quiet -Wall rtl/lint_waivers.vlt $(RTL_LISTS) \
		--top-module $(call top_of,$(b)) $(addprefix -G,$(call params_of,$(b))) && \
	slang -q $(RTL_LISTS) --top $(call top_of,$(b)) $(addprefix -G ,$(call params_of,$(b))) && ) true

test:
	python3 scripts/check_regs.py
	python3 scripts/run_tests.py $(TESTS) --build-dir $(BUILD)

elab:
	@$(foreach b,$(ELAB_BUILDS),\
	scripts/elab.sh $(BUILD)/elab $(call top_of,$(b)) $(call params_of,$(b)) && ) true

mutants:
	python3 scripts/mutants.py run

model:
	model/run.sh

synth:
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=syn/config.mk synth

clean:
	rm -rf $(BUILD)
