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
include tools/gl.mk
include tools/equiv.mk

BUILDS           := payload datahandling payload_x2
LAYOUT_BUILDS    := $(BUILDS)
TOP_payload      := eh_hn_payload
TOP_datahandling := eh_hn_datahandling
TOP_payload_x2   := eh_hn_payload_x2
DEFS_payload      :=
DEFS_datahandling := +define+EH_BUILD_DH
DEFS_payload_x2   :=
START_reset       :=
START_random      = $(call SIM_RANDOM_START,$(SEED))

LINT_WAIVERS := rtl/lint_waivers.vlt

.PHONY: lint test test-long elab unit top-test model ci synth pnr pnr-routes mutants ref-selftest formal formal-faults \
  coverage gate-test xstart gl-models equiv

# LINT
lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint $$b"; \
	  verilator --lint-only -Wall --timing $(LINT_WAIVERS) -f rtl/eh_$$b.f --top-module eh_hn_$$b; \
	  slang -q -f rtl/eh_$$b.f --top eh_hn_$$b; \
	  defs=; if [ $$b = datahandling ]; then defs=-DEH_BUILD_DH; fi; \
	  sva=dv/sva/top.f; if [ $$b = payload_x2 ]; then sva="$$sva -f dv/sva/top_x2.f"; fi; \
	  slang -q $$defs -f rtl/eh_$$b.f -f $$sva $$(grep -v '\.c$$' dv/tb/files_$$b.f) --top tb_eh; \
	done

# TESTS
test:
	BUILD=$(BUILD) python3 dv/run_tests.py

# the two-slice runs that CI leaves out, listed in dv/tests/top_tests_long.txt
test-long:
	BUILD=$(BUILD) python3 dv/run_tests.py --long

unit:
	@test -n "$(U)" || { echo "usage: make unit U=<name>"; exit 2; }
	@mkdir -p $(BUILD)/unit-$(U)
	$(call SIM_RUN,dv/unit/$(U)/files.f,tb_$(U),$(SEED),$(SIM_CACHE) $(UNIT_ARGS))

top-test:
	@mkdir -p $(BUILD)/top-$(CFG)
	$(call SIM_RUN,$(BUILD)/top-$(CFG)/files.f,tb_eh,$(SEED),$(SIM_CACHE) $(DEFS_$(CFG)) $(START_$(START)) +test=$(TEST) $(PLUSARGS))

# The two-slice build also takes the checkers of its split units, once their list exists.
SVA_payload      := dv/sva/top.f
SVA_datahandling := dv/sva/top.f
SVA_payload_x2   := dv/sva/top.f $(wildcard dv/sva/top_x2.f)

.SECONDEXPANSION:
$(BUILD)/top-%/files.f: rtl/eh_%.f $$(SVA_$$*) dv/tb/files_%.f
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

# Formal runs beside the other steps and prints its output when it ends. Its longest task holds one core
# for most of the step, which alone would leave the other cores idle.
ci:
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory formal > $(BUILD)/ci-formal.log 2>&1 & formal=$$!; \
	$(MAKE) --no-print-directory -j1 lint test elab mutants coverage; status=$$?; \
	wait $$formal; formal_status=$$?; \
	echo "formal, run beside the other steps:"; cat $(BUILD)/ci-formal.log; \
	test $$status -eq 0 && test $$formal_status -eq 0

tools-check:
	@for t in $(TOOLS_USED); do command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done

# SYNTHESIS AND TIMING, outside CI
synth:
	@set -e; for b in $(BUILDS); do \
	  out=$(BUILD)/synth/$$b; \
	  mkdir -p $$out; \
	  rm -rf $$out/summary.txt $$out/sta_summary.txt $$out/stages; \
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
PNR_BUILDS   ?= $(LAYOUT_BUILDS)
PNR_NETLISTS ?=
PNR_SOURCE   := $(abspath $(or $(PNR_NETLISTS),$(BUILD)/synth))

# synthesis runs for the laid-out builds only
pnr: BUILDS := $(PNR_BUILDS)
pnr: $(if $(PNR_NETLISTS),,synth)
	@fail=0; for b in $(PNR_BUILDS); do \
	  out=$(abspath $(BUILD))/pnr/$$b; \
	  rm -rf $$out; mkdir -p $$out; \
	  echo "layout $$b"; \
	  ( $(call PNR_RUN,$$b,$(PNR_SOURCE)/$$b/eh_hn_$$b.v,$$out) ) > $$out/flow.log 2>&1 || { tail -20 $$out/flow.log; fail=1; }; \
	  python3 syn/pnr/check.py $$out eh_hn_$$b || fail=1; \
	done; exit $$fail

# trial global route of each build placed by make pnr PNR_TARGET=place
pnr-routes:
	@fail=0; for b in $(PNR_BUILDS); do \
	  out=$(abspath $(BUILD))/pnr/$$b; \
	  ( $(call PNR_ROUTES,$$b,$(PNR_SOURCE)/$$b/eh_hn_$$b.v,$$out) ) > $$out/routes.log 2>&1 \
	    && echo "$$b: routable" || { echo "$$b: not routable or not placed, see $$out/routes.log"; fail=1; }; \
	done; exit $$fail

# NETLIST SIMULATION, outside CI
# GL_NETLIST names each build's netlist, with % for the build. Bound checkers and probes stay out, and the
# file lists keep the build's defines, which the package and the testbench read.
GL_BUILDS  ?= $(BUILDS)
GL_NETLIST ?= $(BUILD)/synth/%/eh_hn_%.v
GL_TEST    ?= smoke

gate-test: gl-models $(addprefix gate-test-,$(GL_BUILDS))

xstart: gl-models $(addprefix xstart-,$(GL_BUILDS))

# the SRAM models against the macros' operation tables
gl-models:
	$(call GL_SIM_RUN,dv/gl/models.f,dv/gl/tb_gl_sram.sv,tb_gl_sram,$(SEED),)

gate-test-%: $(BUILD)/gl-%/tb.f
	$(call GL_SIM_RUN,$<,$(subst %,$*,$(GL_NETLIST)),tb_eh,$(SEED),$(DEFS_$*) +test=$(GL_TEST) $(PLUSARGS))

xstart-%: $(BUILD)/gl-%/xstart.f
	$(call GL_SIM_RUN,$<,$(subst %,$*,$(GL_NETLIST)),tb_xstart,$(SEED),$(DEFS_$*) $(PLUSARGS))

.PRECIOUS: $(BUILD)/gl-%/tb.f $(BUILD)/gl-%/xstart.f

$(BUILD)/gl-%/tb.f: rtl/eh_%.f dv/gl/models.f dv/tb/files_%.f
	@mkdir -p $(dir $@)
	{ grep -E '^\+define\+|_pkg\.sv$$' rtl/eh_$*.f; cat dv/gl/models.f dv/tb/files_$*.f; } > $@

$(BUILD)/gl-%/xstart.f: rtl/eh_%.f dv/gl/models.f
	@mkdir -p $(dir $@)
	{ grep -E '^\+define\+|_pkg\.sv$$' rtl/eh_$*.f; cat dv/gl/models.f; echo dv/gl/tb_xstart.sv; } > $@

# EQUIVALENCE OF THE NETLISTS WITH THE RTL, outside CI
# EQUIV_NETLIST names each build's laid-out netlist, with % for the build: the router's results by default,
# so that it runs after make pnr. It is proved in two steps: the synthesized netlist it was laid out from
# (EQUIV_SYNTH) against the RTL of EQUIV_COMMIT, guided by the stages of that synthesis, then the laid-out
# netlist against the synthesized one, register by register. Only a proof passes. EQUIV_STEPS runs one step
# alone (synth or layout), and before a layout exists, EQUIV_NETLIST set to the synthesized netlist does so too.
EQUIV_BUILDS  ?= $(BUILDS)
EQUIV_NETLIST ?= $(BUILD)/pnr/%/results/ihp-sg13g2/eh_hn_%/base/6_final.v
EQUIV_SYNTH   ?= $(BUILD)/synth/%/eh_hn_%.v
EQUIV_STAGES  ?= $(BUILD)/synth/%/stages
EQUIV_COMMIT  ?= HEAD
EQUIV_STEPS   ?= synth layout

equiv: $(addprefix equiv-,$(EQUIV_BUILDS))

equiv-%:
	@set -e; work=$(abspath $(BUILD))/equiv/$*; \
	synth=$(subst %,$*,$(EQUIV_SYNTH)); net=$(subst %,$*,$(EQUIV_NETLIST)); stages=$(subst %,$*,$(EQUIV_STAGES)); \
	verdict() { case $$2 in \
	  0) echo "equiv $*: $$1: equivalent" ;; \
	  1) echo "equiv $*: $$1: NOT equivalent"; exit 1 ;; \
	  2) echo "equiv $*: $$1: no answer within the budget, counted as a failure"; exit 1 ;; \
	  *) echo "equiv $*: $$1: the check could not run (exit $$2)"; exit 1 ;; \
	esac; }; \
	test -n "$(strip $(EQUIV_STEPS))" -a -z "$(filter-out synth layout,$(EQUIV_STEPS))" \
	  || { echo "equiv $*: EQUIV_STEPS must name synth, layout or both"; exit 1; }; \
	test -f $$synth || { echo "equiv $*: no synthesized netlist $$synth"; exit 1; }; \
	test -f $$net || { echo "equiv $*: no laid-out netlist $$net"; exit 1; }; \
	echo "equiv $*: RTL of $$(git rev-parse $(EQUIV_COMMIT)), synthesized $$synth, laid out $$net"; \
	if [ -n "$(filter synth,$(EQUIV_STEPS))" ]; then \
	  test -d $$stages || { echo "equiv $*: no synthesis stages in $$stages"; exit 1; }; \
	  rm -rf $$work/rtl $$work/synth; mkdir -p $$work/rtl $$work/synth/in; \
	  git archive $(EQUIV_COMMIT) rtl | tar -x -C $$work/rtl; \
	  ( cd $$work/rtl && $(call EQUIV_REF,eh_hn_$*,rtl/eh_$*.f,$$work/synth/in/ref.v) ) > $$work/ref.log 2>&1 \
	    || { tail -20 $$work/ref.log; exit 1; }; \
	  cp $$synth $$work/synth/in/net.v; \
	  cp -r $$stages $$work/synth/in/stages; \
	  $(call EQUIV_JOB,eh_hn_$*,in/stages,$$work/synth/job.yaml); \
	  status=0; ( $(call EQUIV_RUN,$$work/synth) ) > $$work/synth/run.log 2>&1 || status=$$?; \
	  verdict "synthesized netlist against the RTL" $$status; \
	fi; \
	if [ -n "$(filter layout,$(EQUIV_STEPS))" ]; then \
	  if cmp -s $$synth $$net; then echo "equiv $*: the laid-out netlist is the synthesized one"; exit 0; fi; \
	  rm -rf $$work/layout; mkdir -p $$work/layout/in; \
	  cp $$synth $$work/layout/in/golden.v; \
	  cp $$net $$work/layout/in/net.v; \
	  $(call EQUIV_PAIR_JOB,eh_hn_$*,$$work/layout/job.yaml); \
	  status=0; ( $(call EQUIV_RUN,$$work/layout) ) > $$work/layout/run.log 2>&1 || status=$$?; \
	  verdict "laid-out netlist against the synthesized one" $$status; \
	fi
