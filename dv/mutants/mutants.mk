# one-line rtl faults of dv/mutants/mutants.tsv, each built and run in its own copy under
# $(BUILD)/mutants, as make jobs beside the other targets
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_OUT = $(abspath $(BUILD))/mutants
# the steps after the setup run from the copy that the setup makes
MUTANT_SETUP = MAKEFLAGS= MUTANT_BUILD=$(MUTANT_OUT) dv/mutants/run.sh
MUTANT_RUN = MAKEFLAGS= MUTANT_BUILD=$(MUTANT_OUT) $(MUTANT_OUT)/base/dv/mutants/run.sh

# every row, or only the ids given
MUTANT_ROWS := $(shell awk -F '\t' 'NR > 1 { print $$1 ":" $$8 ":" $$9 }' $(MUTANT_TABLE))
MUTANT_IDS ?= $(foreach row,$(MUTANT_ROWS),$(firstword $(subst :, ,$(row))))
mutant_rows = $(filter $(addsuffix :%,$(MUTANT_IDS)),$(MUTANT_ROWS))
mutant_bench = $(word 2,$(subst :, ,$(1)))
mutant_test = $(word 3,$(subst :, ,$(1)))
MUTANT_BENCHES = $(sort $(foreach row,$(mutant_rows),$(call mutant_bench,$(row))))

# the slowest builds start first, so that their rows do not trail the run
MUTANT_FIRST ?= switch_out voq host

.PHONY: mutants mutant-setup

mutant-setup:
	@$(MUTANT_SETUP) setup

define MUTANT_BENCH_RULES
.PHONY: mutant-base-$(1)
mutant-base-$(1): mutant-setup
	@$$(MUTANT_RUN) baseline $(1) $$(sort $$(foreach row,$$(mutant_rows),$$(if $$(filter $(1),$$(call \
	  mutant_bench,$$(row))),$$(call mutant_test,$$(row)))))
endef
$(foreach bench,$(MUTANT_BENCHES),$(eval $(call MUTANT_BENCH_RULES,$(bench))))

define MUTANT_ROW_RULES
.PHONY: mutant-row-$(firstword $(subst :, ,$(1)))
mutant-row-$(firstword $(subst :, ,$(1))): mutant-base-$(call mutant_bench,$(1))
	@$$(MUTANT_RUN) row $(firstword $(subst :, ,$(1)))
endef
$(foreach row,$(mutant_rows),$(eval $(call MUTANT_ROW_RULES,$(row))))

mutants: $(addprefix mutant-base-,$(filter $(MUTANT_FIRST),$(MUTANT_BENCHES))) \
    $(addprefix mutant-row-,$(MUTANT_IDS))
	@$(MUTANT_RUN) report $(MUTANT_IDS)
