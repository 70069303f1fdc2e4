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

.PHONY: lint elab test coverage test-long synth synth-large ram-tables pnr gate-sim gate-test model mutants formal formal-long clean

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
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(PYTHON) scripts/elab.py --top $(TOP) --filelist rtl/szp_$*.f --out $(BUILD)/elab/$*

# Cache the simulators' objects where ccache is installed
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export OBJCACHE

# One instrumented build and run serves both targets: the tests run with
# assertions and coverage, and each leaves a coverage.dat in its run folder.
# make coverage merges and checks what the last make test left.
test:
	$(PYTHON) scripts/run_tests.py --build-dir $(BUILD)/tests --jobs $(JOBS) \
	  --results $(BUILD)/tests/results.tsv

coverage:
	$(PYTHON) scripts/coverage.py --build-dir $(BUILD)/tests --out $(BUILD)/coverage

# Runs too long for CI: 200,000 orders, large-build capacity, long random runs
test-long:
	$(PYTHON) scripts/run_tests.py --list dv/tests_long.list --build-dir $(BUILD)/tests-long --jobs $(JOBS)

# Synthesize and time every build on ASAP7 with the RAM macro view, one
# top-level unit per Yosys process, then time the unit netlists and the
# top-level glue as one block in OpenROAD. Needs FLOW_HOME.
# SYNTH_FLAGS=--speed-script maps with the flow's ABC script instead of the
# single pass, SYNTH_FLAGS=--keep-done keeps units already finished,
# SYNTH_FLAGS=--report-only times the netlists of an earlier run again and
# SYNTH_FLAGS=--block-only times only the block again.
SYNTH_THREADS ?= 2
SYNTH_FLAGS ?=

synth: $(addprefix synth-units-,$(BUILDS))

# Synthesize each build's units SYNTH_PARALLEL at a time, then time the
# block. A large run takes hours and up to two large units' memory, so it
# stays outside CI. Start it with nohup.
SYNTH_PARALLEL  ?= 2

synth-units-%:
	$(PYTHON) scripts/synth.py --build $* --units --parallel $(SYNTH_PARALLEL) \
	  --threads $(SYNTH_THREADS) $(SYNTH_FLAGS) --out $(BUILD)/synth/$*-units

# Synthesize the large build alone, with its log in SYNTH_LARGE_OUT
SYNTH_LARGE_OUT ?= $(BUILD)/synth/large-units

synth-large:
	$(PYTHON) scripts/synth.py --build large --units --parallel $(SYNTH_PARALLEL) \
	  --threads $(SYNTH_THREADS) $(SYNTH_FLAGS) --out $(SYNTH_LARGE_OUT)

# Synthesize a build in one Yosys process, keeping one module per top-level
# unit. A run of the large build this way ran out of memory.
synth-%:
	$(PYTHON) scripts/synth.py --build $* --threads $(SYNTH_THREADS) $(SYNTH_FLAGS) --out $(BUILD)/synth/$*

# Synthesize and time one unit with the build's parameters, for example
# make synth-unit-small UNIT=szp_exposure
synth-unit-%:
	$(if $(UNIT),,$(error UNIT is not set, for example UNIT=szp_exposure))
	$(PYTHON) scripts/synth.py --build $* --unit $(UNIT) --threads $(SYNTH_THREADS) $(SYNTH_FLAGS) \
	  --out $(BUILD)/synth/$*-$(UNIT)

# Print the RAM list of doc/design.rst from both builds
ram-tables:
	$(PYTHON) scripts/ram_tables.py $(addprefix --build ,$(BUILDS))

# Place and route one unit with the stock OpenROAD flow on ASAP7 and check its
# reports, for example make pnr UNIT=szp_framer. A unit that synthesizes to more
# than PNR_CELL_LIMIT cells stops after synthesis and fails. Without UNIT, pnr
# runs every layout of PNR_UNITS, PNR_JOBS at a time, and fails if any of them
# fails; gate-sim and gate-test run every unit of GATE_UNITS in turn. Every
# top-level unit has a run of its own, and a unit too large for one layout run
# is also laid out by its submodules, which PNR_UNITS lists by module name
# after it. Needs FLOW_HOME.
PNR_UNITS ?= szp_framer szp_decision szp_issue szp_rate szp_egress szp_egress_cancel szp_config \
  szp_audit szp_static szp_kill szp_kill_verdict szp_kill_sweep \
  szp_lookup szp_lookup_instr szp_lookup_coid szp_lookup_ai \
  szp_order_table szp_order_store szp_order_free_list szp_order_notional szp_exec \
  szp_exposure szp_exposure_ledger szp_exposure_view szp_exposure_net szp_exposure_fill \
  szp_exposure_readback
GATE_UNITS ?= szp_framer szp_decision szp_issue szp_rate szp_egress szp_config szp_kill_verdict \
  szp_kill_sweep
PNR_CORES ?= 2
PNR_JOBS ?= 2
PNR_CELL_LIMIT ?= 40000
PNR_FLOW   = $(MAKE) -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(UNIT) \
  WORK_HOME=$(abspath $(BUILD))/pnr/$(UNIT) NUM_CORES=$(PNR_CORES)
PNR_RESULTS = $(abspath $(BUILD))/pnr/$(UNIT)/results/asap7/$(UNIT)/base

# Simulate a unit's synthesized netlist from X through reset with Icarus
# Verilog, then beside its elaborated RTL on the same random inputs
GATE_CYCLES ?= 4000
GATE_SEED   ?= 1

# Run top-level tests of the small build in Verilator with the unit's
# synthesized netlist and the platform's cell models in place of its RTL. A
# unit whose layout runs at reduced sizes is synthesized again by the flow at
# the small build's sizes (GATE_PARAMS_<unit> in syn/config.mk), so that its
# netlist fits the small build's instance.
GATE_TESTS   ?= accept_basic kill_account
UNIT_PARAMS   = $(shell sed -n 's/^UNIT_PARAMS_$(UNIT) *= *//p' syn/config.mk)
GATE_SIZES    = $(shell sed -n 's/^GATE_PARAMS_$(UNIT) *= *//p' syn/config.mk)
GATE_PARAMS   = $(or $(GATE_SIZES),$(UNIT_PARAMS))
GATE_WORK     = $(abspath $(BUILD))/$(if $(GATE_SIZES),gate-test/$(UNIT)/flow,pnr/$(UNIT))
GATE_FLOW     = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$(UNIT) \
  WORK_HOME=$(GATE_WORK) NUM_CORES=$(PNR_CORES) "UNIT_PARAMS_$(UNIT)=$(GATE_PARAMS)"

ifeq ($(UNIT),)
pnr:
	$(MAKE) -k -j$(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS))

pnr-unit-%:
	$(MAKE) pnr UNIT=$*

gate-sim gate-test:
	status=0; for unit in $(GATE_UNITS); do $(MAKE) $@ UNIT=$$unit || status=1; done; exit $$status
else
pnr:
	$(if $(FLOW_HOME),,$(error FLOW_HOME is not set))
	@echo "pnr: $(UNIT), logs in $(abspath $(BUILD))/pnr/$(UNIT)/logs"
	$(PNR_FLOW) synth
	$(PYTHON) scripts/pnr_check.py --work $(abspath $(BUILD))/pnr/$(UNIT) --unit $(UNIT) --cell-limit $(PNR_CELL_LIMIT)
	$(PNR_FLOW)
	$(PYTHON) scripts/pnr_check.py --work $(abspath $(BUILD))/pnr/$(UNIT) --unit $(UNIT)

gate-sim:
	$(if $(FLOW_HOME),,$(error FLOW_HOME is not set))
	@echo "gate-sim: $(UNIT)"
	$(PNR_FLOW) synth
	$(PYTHON) dv/gate/gate_sim.py --top $(UNIT) --out $(abspath $(BUILD))/gate/$(UNIT) \
	  --netlist $(PNR_RESULTS)/1_2_yosys.v --rtlil $(PNR_RESULTS)/1_1_yosys_canonicalize.rtlil \
	  --cycles $(GATE_CYCLES) --seed $(GATE_SEED)

gate-test:
	$(if $(FLOW_HOME),,$(error FLOW_HOME is not set))
	@echo "gate-test: $(UNIT) with parameters $(or $(GATE_PARAMS),as instantiated), flow synthesis in $(GATE_WORK)"
	$(GATE_FLOW) synth
	$(PYTHON) dv/gate/gate_test.py --unit $(UNIT) --netlist $(GATE_WORK)/results/asap7/$(UNIT)/base/1_2_yosys.v \
	  --params "$(GATE_PARAMS)" $(addprefix --test ,$(GATE_TESTS)) \
	  --out $(abspath $(BUILD))/gate-test/$(UNIT) --jobs $(JOBS)
endif

model:
	scripts/run_model.sh $(BUILD)/model

mutants:
	$(PYTHON) scripts/mutants.py run --build-dir $(BUILD)/mutants --jobs $(JOBS) \
	  --baseline $(BUILD)/tests/results.tsv

# Unit proofs with SymbiYosys and mutant equivalence with eqy, on two cores
formal:
	$(PYTHON) formal/run_formal.py --build-dir $(BUILD)/formal --jobs 2

# Proofs too long for CI, before each release
formal-long:
	$(PYTHON) formal/run_formal.py --build-dir $(BUILD)/formal-long --jobs 2 --long

clean:
	rm -rf $(BUILD) obj_dir
