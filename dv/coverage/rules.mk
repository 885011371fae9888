# ============================================================================
# rules.mk : make coverage, line and branch coverage of the RTL
# ============================================================================

# The coverage rules need the test lists and commands of every other
# fragment, so they sit in coverage.mk and a second make reads it after the
# whole Makefile.
.PHONY: coverage

coverage:
	@$(MAKE) --no-print-directory -k -j $(JOBS) -f $(firstword $(MAKEFILE_LIST)) -f dv/coverage/coverage.mk \
	  BUILD=$(BUILD) coverage-report
