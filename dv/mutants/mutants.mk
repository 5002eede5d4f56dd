# MUTATION TESTING
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_BUILD := $(BUILD)/mutants
MUTANT_UNITS ?=
MUTANT_JOBS ?= $(JOBS)
MUTANT_TIMEOUT ?= 300
MUTANT_TOOL := dv/mutants/mutant.py --table $(MUTANT_TABLE) --work $(MUTANT_BUILD) --units "$(MUTANT_UNITS)"
MUTANT_IDS := $(shell dv/mutants/mutant.py ids --table $(MUTANT_TABLE) --units "$(MUTANT_UNITS)")
MUTANT_ROWS := $(addprefix mutant-,$(MUTANT_IDS))

.PHONY: mutants mutants-run mutant-baseline $(MUTANT_ROWS)

mutants:
	rm -rf $(MUTANT_BUILD)
	-$(MAKE) -k -j$(MUTANT_JOBS) mutants-run
	$(MUTANT_TOOL) --known dv/known_failures.txt summary

mutants-run: mutant-baseline $(MUTANT_ROWS)

# The unmutated copy runs every named test, so a row is judged only against a test that passes.
mutant-baseline:
	$(MUTANT_TOOL) --timeout $(MUTANT_TIMEOUT) baseline

$(MUTANT_ROWS): mutant-%:
	$(MUTANT_TOOL) --timeout $(MUTANT_TIMEOUT) run $*
