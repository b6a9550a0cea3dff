# Mutation runs, kept out of make test

.PHONY: mutants
mutants:
	$(PYTHON) dv/scripts/mutants.py run --jobs $(JOBS)

# Top module and sources of one test, read by the mutation script for its build check
mutants-files-%:
	@echo '$($*_TOP);$(call test_files,$*)'
