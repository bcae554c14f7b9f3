BUILD   ?= $(abspath ../build/model)
RUMUR   ?= rumur
CC      ?= cc
CFLAGS  ?= -O2 -mcx16
THREADS ?= 0
LIMIT   ?= 300
RFLAGS  ?= --threads $(THREADS)

# CONFIGURATIONS
# name: source model and constant overrides
CONFIGS := protocol-core protocol-atomic protocol-io protocol-err protocol-err2 protocol-err-atomic protocol-err-io \
           protocol-fence protocol-fence2 protocol-stash protocol-stash-err \
           pipeline pipeline-clear slices slices-err slices-retry slices-credit

protocol-core.src     := eh_protocol.m
protocol-core.set     := USE_IO=false USE_ATOM=false USE_UE=false USE_HANG=false AGENT_TRK=1 ONE_REQ=false MAX_REQ=4
protocol-atomic.src   := eh_protocol.m
protocol-atomic.set   := USE_IO=false USE_ATOM=true USE_UE=false USE_HANG=false AGENT_TRK=1 ONE_REQ=true RSPD_CAP=1 MAX_REQ=4
protocol-io.src       := eh_protocol.m
protocol-io.set       := USE_IO=true USE_ATOM=false USE_UE=false USE_HANG=false AGENT_TRK=2 ONE_REQ=true NV=2 RSPD_CAP=1 REQ_CAP=1 NW=2
protocol-err.src      := eh_protocol.m
protocol-err.set      := USE_IO=false USE_ATOM=false USE_UE=true USE_HANG=false AGENT_TRK=1 ONE_REQ=true RSPD_CAP=1 NV=2 NW=2 MAX_UE=1 REQ_CAP=1 USE_DROP=false
protocol-err2.src     := eh_protocol.m
protocol-err2.set     := USE_IO=false USE_ATOM=false USE_UE=true USE_HANG=false AGENT_TRK=2 ONE_REQ=true RSPD_CAP=1 NV=2 NW=2 MAX_UE=2 REQ_CAP=1 USE_DROP=false MAX_REQ=2
protocol-err-atomic.src := eh_protocol.m
protocol-err-atomic.set := USE_IO=false USE_ATOM=true USE_UE=true USE_HANG=false AGENT_TRK=1 ONE_REQ=true RSPD_CAP=1 NV=2 NW=2 MAX_UE=1 REQ_CAP=1 USE_DROP=false
protocol-err-io.src   := eh_protocol.m
protocol-err-io.set   := USE_IO=true USE_ATOM=false USE_UE=true USE_HANG=false AGENT_TRK=2 ONE_REQ=true RSPD_CAP=1 NV=2 NW=2 MAX_UE=1 REQ_CAP=1 USE_DROP=false MAX_REQ=2
protocol-fence.src    := eh_protocol.m
protocol-fence.set    := USE_IO=false USE_ATOM=false USE_UE=true USE_HANG=true USE_READMIT=true USE_FORCE=true AGENT_TRK=1 ONE_REQ=true NW=2 RSPD_CAP=1 NV=2 REQ_CAP=1 USE_DROP=false
protocol-fence2.src   := eh_protocol.m
protocol-fence2.set   := USE_IO=false USE_ATOM=false USE_UE=true USE_HANG=true USE_READMIT=true MAX_HANG=2 AGENT_TRK=1 ONE_REQ=true NW=2 RSPD_CAP=1 NV=2 REQ_CAP=1 USE_DROP=false MAX_REQ=2
protocol-stash.src    := eh_protocol.m
protocol-stash.set    := USE_IO=true USE_STASH=true USE_ATOM=false USE_UE=false USE_HANG=true AGENT_TRK=2 ONE_REQ=true NV=2 RSPD_CAP=1 REQ_CAP=1 NW=1 MAX_REQ=3
protocol-stash-err.src := eh_protocol.m
protocol-stash-err.set := USE_IO=true USE_STASH=true USE_ATOM=false USE_UE=true USE_HANG=false AGENT_TRK=2 ONE_REQ=true NV=2 RSPD_CAP=1 REQ_CAP=1 NW=2 MAX_REQ=2 USE_DROP=false
protocol.rflags       := --deadlock-detection stuck --symmetry-reduction heuristic
slices.src            := eh_slices.m
slices.set            := USE_DROP=false USE_UE=false
slices-err.src        := eh_slices.m
slices-err.set        := USE_DROP=false MAX_REQ=2
slices-retry.src      := eh_slices.m
slices-retry.set      := USE_UE=false USE_HANG=false USE_READMIT=false MAX_REQ=4
slices-credit.src     := eh_slices.m
slices-credit.set     := USE_UE=false USE_HANG=false USE_READMIT=false MAX_REQ=4 ANY_CREDIT=true
pipeline.src          := eh_pipeline.m
pipeline.rflags       := --deadlock-detection off
pipeline.set          :=
pipeline-clear.src    := eh_pipeline.m
pipeline-clear.set    := MAX_CLEAR=2 MAX_SCRUB=0

# replaced rules: configuration, the switch that puts the rule back, and an optional larger budget
PLANS := protocol-core:PLAN_RESERVATION protocol-io:PLAN_IO_ORDER \
         protocol-fence:PLAN_TIMER protocol-fence:PLAN_FENCE_ERR protocol-fence:PLAN_RESV_TIMER \
         protocol-fence:PLAN_READMIT protocol-err2:PLAN_ERR_PARK protocol-err2:PLAN_FLUSH_RUN \
         pipeline:PLAN_WAKE pipeline:PLAN_RELEASE pipeline:PLAN_INT_WAKE pipeline:PLAN_CAM_CLOSE pipeline:PLAN_ERR_PARK \
         pipeline:CUT_INTERLOCK pipeline:CUT_BUSY \
         slices:PLAN_READMIT_ZERO slices:PLAN_READMIT_KEEP slices-err:PLAN_EARLY_LIVE slices:PLAN_PEER_DELAY \
         protocol-stash:PLAN_STASH_U protocol-stash:PLAN_STASH_BUSY protocol-fence:PLAN_FWD_TIMER

.PHONY: all run plan clean $(CONFIGS)

all: run

# verifiers build in parallel under -j, and run one after another so each has every thread
run: $(foreach c,$(CONFIGS),$(BUILD)/$(c))
	@fail=0; for c in $(CONFIGS); do ./check.sh $(BUILD)/$$c $(LIMIT) || fail=1; done; exit $$fail

# model text with the overrides applied, then the verifier
define config_rules
$(BUILD)/$(1).m: $$($(1).src) Makefile | $(BUILD)
	sed -e '' $$(foreach kv,$$($(1).set),-e 's/^  $$(firstword $$(subst =, ,$$(kv))) *: [^;]*;/  $$(firstword $$(subst =, ,$$(kv))) : $$(lastword $$(subst =, ,$$(kv)));/') $$< > $$@

$(BUILD)/$(1): $(BUILD)/$(1).m
	$(RUMUR) $(RFLAGS) $$(if $$(filter protocol% slices%,$(1)),$$(protocol.rflags),$$(pipeline.rflags)) --output $$@.c $$<
	$(CC) $(CFLAGS) -o $$@ $$@.c -lpthread

$(1): $(BUILD)/$(1)
	@./check.sh $(BUILD)/$(1) $(LIMIT)
endef
$(foreach c,$(CONFIGS),$(eval $(call config_rules,$(c))))

# each replaced rule: model with the switch set, verifier, and a result that must be a failure
plan_name = $(word 1,$(subst :, ,$(1))).$(word 2,$(subst :, ,$(1)))
PLAN_RESULTS := $(foreach p,$(PLANS),$(BUILD)/$(call plan_name,$(p)).result)

# a cover that is not reached does not count as the failure of a replaced rule
plan: $(PLAN_RESULTS)
	@cat $(PLAN_RESULTS)
	@! grep -L '^FAIL' $(PLAN_RESULTS) | grep -q .
	@! grep -q 'not hit' $(PLAN_RESULTS)

define plan_rules
$(BUILD)/$(1).$(2).result: $(BUILD)/$(1).m
	sed -e 's/^  $(2) *: *false;/  $(2) : true;/' \
	  $(if $(3),-e 's/^  $(word 1,$(subst =, ,$(3))) *: [^;]*;/  $(word 1,$(subst =, ,$(3))) : $(word 2,$(subst =, ,$(3)));/') \
	  $$< > $(BUILD)/$(1).$(2).m
	grep -q '^  $(2) : true;' $(BUILD)/$(1).$(2).m
	$(RUMUR) $(RFLAGS) $$(if $$(filter protocol% slices%,$(1)),$$(protocol.rflags),$$(pipeline.rflags)) \
	  --output $(BUILD)/$(1).$(2).c $(BUILD)/$(1).$(2).m
	$(CC) $(CFLAGS) -o $(BUILD)/$(1).$(2) $(BUILD)/$(1).$(2).c -lpthread
	./check.sh $(BUILD)/$(1).$(2) $(LIMIT) > $$@ || true
endef
$(foreach p,$(PLANS),$(eval $(call plan_rules,$(word 1,$(subst :, ,$(p))),$(word 2,$(subst :, ,$(p))),$(word 3,$(subst :, ,$(p))))))

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
