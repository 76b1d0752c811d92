BUILD ?= build

# Builds checked by lint and elab, each TOP or TOP:PARAM=VALUE,PARAM=VALUE
BUILDS ?= ldg_sync ldg_cdc_count ldg_cdc_bundle ldg_async_fifo \
	ldg_secded_enc ldg_secded_enc:DATA_BITS=8 ldg_secded_dec ldg_secded_dec:DATA_BITS=5 \
	ldg_ram_1p:WORDS=64,WIDTH=39 ldg_ram_1p:WORDS=256,WIDTH=156 ldg_ram_1p:WORDS=2048,WIDTH=30 \
	ldg_ram_2p:WORDS=64,WIDTH=39 ldg_ram_2p:WORDS=1024,WIDTH=156 ldg_ram_2p:WORDS=300,WIDTH=40
LINT_BUILDS ?= $(BUILDS)
ELAB_BUILDS ?= $(BUILDS)
TESTS ?= dv/tests.list

RTL_LISTS := -f rtl/ldg.f -f rtl/sram_models.f

# Split TOP:P=V,P=V into the top and its parameters
top_of = $(firstword $(subst :, ,$(1)))
params_of = $(subst $(comma), ,$(word 2,$(subst :, ,$(1))))
comma := ,

.PHONY: lint test elab model synth clean

lint:
	@$(foreach b,$(LINT_BUILDS),\
	echo "lint $(b)" && \
	verilator --lint-only --quiet -Wall rtl/lint_waivers.vlt $(RTL_LISTS) \
		--top-module $(call top_of,$(b)) $(addprefix -G,$(call params_of,$(b))) && \
	slang -q $(RTL_LISTS) --top $(call top_of,$(b)) $(addprefix -G ,$(call params_of,$(b))) && ) true

test:
	python3 scripts/run_tests.py $(TESTS) --build-dir $(BUILD)

elab:
	@$(foreach b,$(ELAB_BUILDS),\
	scripts/elab.sh $(BUILD)/elab $(call top_of,$(b)) $(call params_of,$(b)) && ) true

model:
	model/run.sh

synth:
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=syn/config.mk synth

clean:
	rm -rf $(BUILD)
