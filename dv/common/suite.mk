# Each test of a top-level suite runs in its own simulator process on the
# binary built once, so a test that stops the simulator does not take the
# later ones with it, and under make -j the tests run as parallel jobs. A test
# whose log shows an assertion failure or a DRAM model violation fails, and a
# test marked expect_fail that fails as expected is listed as XFAIL. A test
# that upsets the design on purpose can name in TRIPS_<test> the assertions it
# must trip, and it then passes only if exactly those fail and nothing else.
# The simulator's output is line-buffered, so that its lines and the
# testbench's do not cut each other in the shared log, and the checks of the
# log still count names and messages rather than whole lines.
# The results file of an earlier run is removed first, because cocotb's sim
# target removes it in a job that a parallel make may run after it has found
# the file up to date, which skips the simulation.
RUNS := $(addprefix run-,$(TESTS))
VERDICTS = $(addprefix $(SIM_BUILD)/,$(addsuffix .verdict,$(TESTS)))

.PHONY: suite $(RUNS)
suite: $(RUNS)
	@! grep -h '^FAIL' $(VERDICTS)

$(RUNS): run-%: $(SIM_BUILD)/Vtop
	@rm -f $(SIM_BUILD)/$*.verdict $(SIM_BUILD)/$*_coverage.dat $(SIM_BUILD)/$*.xml
	@$(MAKE) --no-print-directory sim -o $(SIM_BUILD)/Vtop.mk -o $(SIM_BUILD)/Vtop SIM_CMD_PREFIX="stdbuf -oL -eL" \
	  COCOTB_TEST_FILTER="\.$*$$" COCOTB_RESULTS_FILE=$(SIM_BUILD)/$*.xml \
	  > $(SIM_BUILD)/$*.log 2>&1; \
	if [ -n "$(TRIPS_$*)" ]; then \
	  expected=$$(printf '%s\n' $(TRIPS_$*) | sort -u | xargs); \
	  tripped=$$(grep -o 'Assertion failed in [^ :]*:' $(SIM_BUILD)/$*.log | sed 's/.*\.//; s/:$$//' | sort -u | xargs); \
	  others=$$(( $$(grep -o '%Error' $(SIM_BUILD)/$*.log | wc -l) - $$(grep -o 'Assertion failed in' $(SIM_BUILD)/$*.log | wc -l) )); \
	  clean=$$([ "$$tripped" = "$$expected" ] && [ "$$others" = 0 ] && echo 1); \
	else \
	  clean=$$(grep -q '%Error' $(SIM_BUILD)/$*.log || echo 1); \
	fi; \
	if grep -q 'FAIL=0' $(SIM_BUILD)/$*.log && grep -q 'PASS=1' $(SIM_BUILD)/$*.log \
	  && [ -n "$$clean" ]; then \
	  if grep -q 'failed as expected' $(SIM_BUILD)/$*.log; then echo "XFAIL $*"; else echo "PASS $*"; fi; \
	else echo "FAIL $* (log $(SIM_BUILD)/$*.log)"; fi > $(SIM_BUILD)/$*.verdict
	@cat $(SIM_BUILD)/$*.verdict
