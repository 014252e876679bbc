# line, branch and cover point coverage of the rtl over every bench's ci tests, built with
# coverage in a folder of its own so that make test is unchanged
COVER_BUILD = $(BUILD)/coverage
COVER_FLAGS := --coverage-line --coverage-user
COVER_TARGET ?= 90

.PHONY: coverage

coverage:
	rm -f $(COVER_BUILD)/*/*.cover.dat $(COVER_BUILD)/merged.dat
	$(MAKE) BUILD=$(COVER_BUILD) VL_COVER="$(COVER_FLAGS)" $(addprefix test-,$(BENCHES))
	verilator_coverage --write $(COVER_BUILD)/merged.dat $(COVER_BUILD)/*/*.cover.dat
	dv/coverage/report.sh $(COVER_BUILD)/merged.dat $(COVER_TARGET)
