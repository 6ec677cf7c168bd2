SIM_RUN := $(ROOT)/tools/run_cocotb.sh
TEST_DIR := $(BUILD)/test

# TESTS
.PHONY: test $(addprefix test-,$(TESTS) $(SWEEP_TESTS))
test: $(addprefix test-,$(TESTS))
	@python3 $(ROOT)/dv/summarize.py $(TEST_DIR) $(TESTS)

# A test fragment sets NAME_RANDOM_INIT := 1 to start every register of its top from a random value
random_init = $(if $($(1)_RANDOM_INIT),--two-state=random:$(SEED) --two-state-module $($(1)_TOP))

# STOP_AT_ERROR=1 ends a run at the simulator's first error, such as a failed assertion. The mutant
# runs set it, because the first error already fails the run.
stop_at_error = $(if $(filter 1,$(STOP_AT_ERROR)),--stop-after-errors 1)

$(addprefix test-,$(TESTS) $(SWEEP_TESTS)): test-%:
	@mkdir -p $(TEST_DIR)/$*
	@if PYTHONPATH=$(ROOT)/$($*_PYPATH) $(SIM_RUN) $(TEST_DIR)/$* $($*_TOP) $($*_MODULE) $(ROOT)/$($*_FLIST) $(SEED) $(call random_init,$*) $(stop_at_error) $($*_ARGS) > $(TEST_DIR)/$*.log 2>&1; \
	  then echo pass > $(TEST_DIR)/$*.verdict; else echo fail > $(TEST_DIR)/$*.verdict; fi
	@echo "== $*: $$(cat $(TEST_DIR)/$*.verdict)"; grep -E "^(PASS|FAIL|SKIP) |failed|no test ran|no readable" $(TEST_DIR)/$*.log || true

# LINT
# Both builds of the buffers: flops, and the register-file macro that synthesis and layout use
# (ELS_RAM_MACRO), with the macro's simulation model in its place
RAM_MODEL := $(ROOT)/dv/macros/fakeregfile_128x64.v
lint:
	verilator --lint-only -Wall -F $(RTL_F) --top-module $(TOP)
	verilator --lint-only -Wall -DELS_RAM_MACRO -F $(RTL_F) $(RAM_MODEL) --top-module $(TOP)
	slang -q -F $(RTL_F) --top $(TOP)
	slang -q -D ELS_RAM_MACRO -F $(RTL_F) $(RAM_MODEL) --top $(TOP)

# ELABORATION CHECK: no latch outside the clock gate, no loop, no undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	cd $(BUILD)/elab && gatesyn lint --top $(TOP) --rules chip --no-latches --blackbox els_clk_gate -F $(RTL_F)

# PROTOCOL MODELS, outside CI
model:
	bash $(ROOT)/model/run.sh $(BUILD)/model

# COVERAGE: the same cocotb tests on Verilator, counting lines, branches and cover points
# The report runs also when a test failed, and the target fails on either.
COV_DIR := $(BUILD)/cov
COV_RUN := $(ROOT)/tools/run_cocotb_cov.sh
# The longest runs start first: the training unit test, then one top-level test that builds the
# shared model while the other unit tests build theirs, then the longest top-level tests
COV_LONG := train_unit top_smoke $(filter %_unit,$(TESTS)) pwr_relock_long pwr_probe pwr_probe_s2 \
  pwr_probe_s3 pwr_entry mixed_ci pwr_reset stress_ci traffic_random drift_variable drift_fixed pwr_sparse \
  drift_clk4 pwr_wake drift_sensor pwr_relock
uniq = $(if $(1),$(firstword $(1)) $(call uniq,$(filter-out $(firstword $(1)),$(1))))
COV_FIRST := $(call uniq,$(foreach test,$(COV_LONG),$(filter $(test),$(TESTS))))
# The repeats in COV_REPEATS run in make test only, for the reason given beside that list
COV_TESTS ?= $(filter-out $(COV_REPEATS),$(COV_FIRST) $(filter-out $(COV_FIRST),$(TESTS)))
.PHONY: coverage $(addprefix cov-,$(TESTS))
coverage: $(addprefix cov-,$(COV_TESTS))
	@status=0; \
	python3 $(ROOT)/dv/summarize.py $(COV_DIR) $(COV_TESTS) || status=1; \
	python3 $(ROOT)/dv/coverage_report.py $(COV_DIR)/report $(addprefix $(COV_DIR)/,$(COV_TESTS)) || status=1; \
	exit $$status

$(addprefix cov-,$(TESTS)): cov-%:
	@mkdir -p $(COV_DIR)/$*
	@if PYTHONPATH=$(ROOT)/$($*_PYPATH) $(COV_RUN) $(COV_DIR)/$* $(COV_DIR)/models $($*_TOP) $($*_MODULE) $(ROOT)/$($*_FLIST) $(SEED) $($*_ARGS) > $(COV_DIR)/$*.log 2>&1; \
	  then echo pass > $(COV_DIR)/$*.verdict; else echo fail > $(COV_DIR)/$*.verdict; fi
	@echo "== cov $*: $$(cat $(COV_DIR)/$*.verdict)"
