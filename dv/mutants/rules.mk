# ============================================================================
# rules.mk : mutant campaign over the RTL units
# ============================================================================

MUTANT_JOBS ?= $(shell n=$$(nproc); echo $$((n < 4 ? n : 4)))

.PHONY: mutants
mutants:
	@python3 dv/mutants/run.py --table dv/mutants/mutants.tsv --scratch $(BUILD)/mutants \
	  --jobs $(MUTANT_JOBS)

# Files a test needs, read by the mutant runner
mutant-deps-%:
	@echo $($*_DEPS)
