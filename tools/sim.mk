# Simulation: the test runner and its simulator
SIMULATOR := poppy
TEST_RUNNER := tools/run_tests.sh
TEST_LIST ?= dv/tests/tests.list
TEST_TIMEOUT ?= 600

test_run = BUILD=$(BUILD) SIMULATOR=$(SIMULATOR) TEST_TIMEOUT=$(TEST_TIMEOUT) \
  $(TEST_RUNNER) --list $(TEST_LIST) $(if $(CI_COSTS),--costs $(CI_COSTS)) \
  $(if $(TESTS),--tests '$(TESTS)')
