# Tejat-WAF build and test entry points. Tool commands live in tools/tools.mk.

BUILD ?= build
SEED ?= 1
include tools/tools.mk
include tools/pnr.mk

RTL_F := rtl/tjw_waf.f
CHECKERS_F := dv/checkers/tjw_checkers.f
KNOWN := dv/known_failures.txt
PY_PATH := dv/tests:dv/tb:dv/model
LAYOUT_F := rtl/tjw_waf_layout.f

UNIT_TESTS := $(sort $(notdir $(wildcard dv/unit/*)))
# The longest modules start first, longest first, so the pool ends sooner
LONG_TESTS := test_tjw_flows test_tjw_targets test_tjw_bigram_targets test_tjw_vhost_targets test_tjw_scrub_targets \
  test_tjw_h2_limits test_tjw_h2_random test_tjw_h2_review test_tjw_latency_load test_tjw_scrub test_tjw_vhost_control test_tjw_load \
  test_tjw_early_targets test_tjw_corners test_tjw_encoded test_tjw_vhost_random test_tjw_vhost test_tjw_bigram \
  test_tjw_early
ALL_TOP_TESTS := $(sort $(basename $(notdir $(wildcard dv/tests/test_*.py))))
TOP_LONG := $(filter $(ALL_TOP_TESTS),$(LONG_TESTS))
TOP_TESTS := $(TOP_LONG) $(filter-out $(LONG_TESTS),$(ALL_TOP_TESTS))

.PHONY: all lint test model-test unit-test top-test sim-pool elab formal coverage mutants mutant-test synth pnr \
  release-eq checker-faults clean
all: lint test elab

# Lint both shipped builds, and every RTL file in Verible's format
lint:
	@status=0; for f in rtl/*.v rtl/*.vh; do \
	  verible-verilog-format --verify $$f > /dev/null 2>&1 || { echo "lint: $$f is not formatted"; status=1; }; \
	done; exit $$status
	verilator --lint-only -Wall -Irtl rtl/lint_waivers.vlt -F $(RTL_F) --top-module tjw_waf
	verilator --lint-only -Wall -Irtl rtl/lint_waivers.vlt -F $(LAYOUT_F) --top-module tjw_waf
	slang -q -Irtl -F $(RTL_F) --top tjw_waf
	slang -q -Irtl -F $(LAYOUT_F) --top tjw_waf

# Model self-tests, unit testbenches, then the top level
test:
	@status=0; \
	$(MAKE) -s model-test || status=1; \
	$(MAKE) -s sim-pool POOL="$(addprefix top/,$(TOP_LONG)) $(addprefix unit/,$(UNIT_TESTS)) \
	  $(addprefix top/,$(filter-out $(TOP_LONG),$(TOP_TESTS)))" || status=1; \
	python3 dv/results.py total $(BUILD)/test/summary.txt || status=1; \
	exit $$status

model-test:
	@mkdir -p $(BUILD)/test
	@rm -f $(BUILD)/test/summary.txt
	python3 -m pytest -q -p no:cacheprovider --junitxml=$(BUILD)/test/model.xml dv/model
	@python3 dv/results.py check $(BUILD)/test/model.xml model $(KNOWN) $(BUILD)/test/summary.txt

# Unit and top-level modules run side by side, each into its own log, printed in order
JOBS ?= $(shell nproc)
# A unit's run_options file, where there is one, adds its options (parameters, for example)
SIM_UNIT = $(SIM_COCOTB) -t tjw_$(1) -m test_$(1) -p dv/unit/$(1):dv/tb:dv/model -b $(BUILD)/test/unit_$(1) \
  $$(cat dv/unit/$(1)/run_options 2>/dev/null)
SIM_TOP = $(SIM_COCOTB) -t tjw_waf -m $(1) -p $(PY_PATH) -b $(BUILD)/test/$(1)
SIM_COMMON = -s $(SEED) -R $(SEED) -x $(KNOWN) -r $(BUILD)/test/summary.txt -f $(RTL_F) -f $(CHECKERS_F)

unit-test:
	@$(MAKE) -s sim-pool POOL="$(addprefix unit/,$(UNIT_TESTS))"

top-test:
	@$(MAKE) -s sim-pool POOL="$(addprefix top/,$(TOP_TESTS))"

sim-pool:
	@mkdir -p $(BUILD)/test/logs
	@for name in $(POOL); do rm -f $(BUILD)/test/logs/$$(echo $$name | tr / _).*; done
	@printf '%s\n' $(POOL) | xargs -P $(JOBS) -I{} sh -c 'name={}; kind=$${name%%/*}; m=$${name#*/}; \
	  log=$(BUILD)/test/logs/$${kind}_$$m; \
	  if [ $$kind = unit ]; then $(call SIM_UNIT,$$m) $(SIM_COMMON) > $$log.out 2>&1; \
	  else $(call SIM_TOP,$$m) $(SIM_COMMON) > $$log.out 2>&1; fi; echo $$? > $$log.rc'
	@status=0; for name in $(POOL); do log=$(BUILD)/test/logs/$$(echo $$name | tr / _); \
	  cat $$log.out; [ "$$(cat $$log.rc 2>/dev/null)" = 0 ] || status=1; done; exit $$status

# Whole-design elaboration check
elab:
	$(ELAB_CHECK) --top tjw_waf -F $(RTL_F)

# Line and branch coverage of the top-level tests, on Verilator
coverage:
	dv/coverage/run_verilator.sh -b $(BUILD)/coverage -s $(SEED) -x $(KNOWN)

# Planted faults of the units whose own tests pass, each on a copy of rtl/
mutants:
	python3 dv/mutants/mutate.py run --jobs $(shell nproc)
	$(MAKE) -s checker-faults

# Planted faults that a checker must report by its assertion's name
checker-faults:
	python3 dv/mutants/checker_faults.py --build $(abspath $(BUILD))/checker_faults

# One mutant's run: MUTANT_TEST is unit/NAME or top/MODULE, MUTANT_FILTER picks its cases; a listed
# known failure kills nothing
mutant-test:
	$(SIM_COCOTB) -t $(if $(filter unit/%,$(MUTANT_TEST)),tjw_$(notdir $(MUTANT_TEST)),tjw_waf) \
	  -m test_$(patsubst test_%,%,$(notdir $(MUTANT_TEST))) \
	  -p $(if $(filter unit/%,$(MUTANT_TEST)),dv/unit/$(notdir $(MUTANT_TEST)):dv/tb:dv/model,$(PY_PATH)) \
	  -b $(MUTANT_BUILD) -s $(SEED) -R $(SEED) -x $(KNOWN) -f $(MUTANT_RTL)/tjw_waf.f -f $(CHECKERS_F) \
	  $(if $(MUTANT_FILTER),-k $(MUTANT_FILTER))

# Proofs side by side, each into its own log, printed in order
formal:
	@mkdir -p $(BUILD)/formal
	@ls -d formal/*/ | xargs -P $(JOBS) -I{} sh -c 'name=$$(basename {}); \
	  (cd {} && sby -f --prefix $(abspath $(BUILD))/formal/$$name $$name.sby) \
	  > $(BUILD)/formal/$$name.out 2>&1; echo $$? > $(BUILD)/formal/$$name.rc'
	@status=0; for d in formal/*/; do name=$$(basename $$d); \
	  tail -5 $(BUILD)/formal/$$name.out; \
	  [ "$$(cat $(BUILD)/formal/$$name.rc 2>/dev/null)" = 0 ] || { echo "formal: $$name failed"; status=1; }; \
	done; exit $$status

synth:
	$(SYNTH) $(BUILD)/synth

# Unit-by-unit layout at layout size, each routed netlist proved against its RTL
pnr:
	$(PNR) $(BUILD)/pnr $(PNR_UNITS)

# A unit whose RTL was only rewritten, proved equal to REVISION's at layout size
release-eq:
	$(EQ_RELEASE) $(BUILD)/release_eq $(REVISION) $(UNIT)

clean:
	rm -rf $(BUILD)
