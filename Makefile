# Eranthis-HN build and test targets.

BUILD    ?= build
SEED     ?= 1
CFG      ?= payload
TEST     ?= smoke
PLUSARGS ?=
START    ?= reset
include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

BUILDS           := payload datahandling
TOP_payload      := eh_hn_payload
TOP_datahandling := eh_hn_datahandling
DEFS_payload      :=
DEFS_datahandling := +define+EH_BUILD_DH
START_reset       :=
START_random      = $(call SIM_RANDOM_START,$(SEED))

LINT_WAIVERS := rtl/lint_waivers.vlt

.PHONY: lint test elab unit top-test model ci synth pnr mutants ref-selftest formal formal-faults coverage

# LINT
lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint $$b"; \
	  verilator --lint-only -Wall --timing $(LINT_WAIVERS) -f rtl/eh_$$b.f --top-module eh_hn_$$b; \
	  slang -q -f rtl/eh_$$b.f --top eh_hn_$$b; \
	done

# TESTS
test:
	BUILD=$(BUILD) python3 dv/run_tests.py

unit:
	@test -n "$(U)" || { echo "usage: make unit U=<name>"; exit 2; }
	@mkdir -p $(BUILD)/unit-$(U)
	$(call SIM_RUN,dv/unit/$(U)/files.f,tb_$(U),$(SEED),$(SIM_CACHE) $(UNIT_ARGS))

top-test:
	@mkdir -p $(BUILD)/top-$(CFG)
	$(call SIM_RUN,$(BUILD)/top-$(CFG)/files.f,tb_eh,$(SEED),$(SIM_CACHE) $(DEFS_$(CFG)) $(START_$(START)) +test=$(TEST) $(PLUSARGS))

$(BUILD)/top-%/files.f: rtl/eh_%.f dv/sva/top.f dv/tb/files_%.f
	@mkdir -p $(dir $@)
	cat $^ > $@

top-test: $(BUILD)/top-$(CFG)/files.f

# REFERENCE MODEL SELF-TEST
ref-selftest:
	@mkdir -p $(BUILD)/ref
	cc -O2 -Wall -std=c99 -o $(BUILD)/ref/eh_ref_test dv/model/eh_ref_test.c dv/model/eh_ref.c dv/model/eh_ref_atomic.c dv/model/eh_ref_axi.c
	$(BUILD)/ref/eh_ref_test

# ELABORATION
elab:
	@set -e; for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  $(call ELAB_CHECK,rtl/eh_$$b.f,eh_hn_$$b); \
	done

# MUTANTS: each row of dv/mutants/mutants.tsv applied to a copy and run against its test
mutants:
	BUILD=$(BUILD) python3 dv/mutants/run.py $(MUTANT_ARGS)

# COVERAGE: line and branch coverage of the unit and top-level tests, target 90 %
coverage:
	BUILD=$(BUILD) python3 dv/coverage/run.py

# FORMAL PROOFS
formal:
	python3 dv/formal/run.py --build $(BUILD)/formal

# every proof against faulty copies of the RTL, outside CI
formal-faults:
	python3 dv/formal/run.py --build $(BUILD)/formal --faults

# MODEL CHECK, outside CI
model:
	$(MAKE) -C model BUILD=$(abspath $(BUILD))/model

ci: lint test elab mutants formal coverage

tools-check:
	@for t in $(TOOLS_USED); do command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done

# SYNTHESIS AND TIMING, outside CI
synth:
	@set -e; for b in $(BUILDS); do \
	  out=$(BUILD)/synth/$$b; \
	  mkdir -p $$out; \
	  rm -f $$out/summary.txt $$out/sta_summary.txt; \
	  echo "synth $$b"; \
	  $(call SYNTH_RUN,eh_hn_$$b,rtl/eh_$$b.f,$$out) > $$out/synth.log 2>&1 || { tail -20 $$out/synth.log; exit 1; }; \
	  $(call STA_RUN,eh_hn_$$b,$$out/eh_hn_$$b.v,$$out) > $$out/sta.log 2>&1 || { tail -20 $$out/sta.log; exit 1; }; \
	  cat $$out/summary.txt $$out/sta_summary.txt; \
	done
	@fail=0; for b in $(BUILDS); do \
	  awk -v build=$$b '$$1 == "latches" { seen++; if ($$2 > 0) { print build ": latches in the netlist"; bad = 1 } } \
	    $$1 == "setup_wns_slow_ns" { seen++; if ($$2 < 0) { print build ": setup missed at the slow corner"; bad = 1 } } \
	    END { if (seen != 2) { print build ": summary incomplete"; bad = 1 }; exit bad }' \
	    $(BUILD)/synth/$$b/summary.txt || fail=1; \
	done; exit $$fail

# LAYOUT, outside CI: the synthesis netlists through the router, then the sign-off check
# PNR_NETLISTS names a folder of earlier netlists (<build>/eh_hn_<build>.v) and skips synthesis.
PNR_BUILDS   ?= $(BUILDS)
PNR_NETLISTS ?=
PNR_SOURCE   := $(abspath $(or $(PNR_NETLISTS),$(BUILD)/synth))

pnr: $(if $(PNR_NETLISTS),,synth)
	@fail=0; for b in $(PNR_BUILDS); do \
	  out=$(abspath $(BUILD))/pnr/$$b; \
	  rm -rf $$out; mkdir -p $$out; \
	  echo "layout $$b"; \
	  ( $(call PNR_RUN,$$b,$(PNR_SOURCE)/$$b/eh_hn_$$b.v,$$out) ) > $$out/flow.log 2>&1 || { tail -20 $$out/flow.log; fail=1; }; \
	  python3 syn/pnr/check.py $$out eh_hn_$$b || fail=1; \
	done; exit $$fail
