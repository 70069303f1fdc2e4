# Suizhou-PTR

BUILD  ?= build
TOP    ?= szp_gate
BUILDS ?= large small
JOBS   ?= $(shell nproc)
PYTHON ?= python3

SVA_LIST   := rtl/szp_sva.f
MACRO_VIEW := -f syn/szp_ram_macros.f -f syn/szp_ram_models.f
WAIVERS    := rtl/lint/waivers.vlt

# slang waiver: a width cast written for parameterized sizes is a no-op in some builds
SLANG_WAIVERS := -Wno-useless-cast

.PHONY: lint elab test model mutants clean

# Lint every build with both tools. The RAM macro view gets slang only, because
# Verilator takes minutes over thousands of macro instances.
lint: $(addprefix lint-,$(BUILDS)) $(addprefix macro-lint-,$(BUILDS))

lint-%:
	@echo "lint: $* build, Verilator"
	verilator --lint-only -Wall --top-module $(TOP) $(WAIVERS) -f rtl/szp_$*.f -f $(SVA_LIST)
	@echo "lint: $* build, slang"
	slang --quiet -Wextra -Werror $(SLANG_WAIVERS) --top $(TOP) -f rtl/szp_$*.f -f $(SVA_LIST)

macro-lint-%:
	@echo "lint: $* build with RAM macros, slang"
	slang --quiet -Wextra -Werror $(SLANG_WAIVERS) --top $(TOP) -f rtl/szp_$*.f $(MACRO_VIEW)

# Elaborate every build in Yosys
# Elaborate the small build by default; the large build takes about 17 minutes
# in the Yosys check pass, so it runs as elab-large outside the per-landing CI
ELAB_BUILDS ?= small

elab: $(addprefix elab-,$(ELAB_BUILDS))

elab-%:
	$(PYTHON) scripts/elab.py --top $(TOP) --filelist rtl/szp_$*.f --out $(BUILD)/elab/$*

test:
	$(PYTHON) scripts/run_tests.py --build-dir $(BUILD)/tests --jobs $(JOBS)

model:
	scripts/run_model.sh $(BUILD)/model

mutants:
	$(PYTHON) scripts/mutants.py run --build-dir $(BUILD)/mutants --jobs $(JOBS)

clean:
	rm -rf $(BUILD) obj_dir
