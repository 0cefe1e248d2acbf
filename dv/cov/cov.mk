# Line, branch and cover-point coverage. COVERAGE=1 builds every simulation with counters and
# each test writes its own data file beside its log. make ci builds with COVERAGE=1.
COVERAGE ?= 0
COVERAGE_FLAGS := --coverage-line --coverage-user
COV_DIR = $(BUILD)/cov

# The flags reach the simulation builds only. The runtime objects do not depend on them, so
# builds with and without coverage share one runtime.
ifeq ($(COVERAGE),1)
COV_VFLAGS := $(COVERAGE_FLAGS)
TB_FILES += dv/cov/lhn_cov_dir_op.sv dv/cov/lhn_cov_dir_ecc.sv dv/cov/lhn_cov_dir_victim.sv \
	dv/cov/lhn_cov_port.sv \
	dv/cov/lhn_cov_bind.sv
endif

# test arguments that name the test's own data file
cov_args = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(1).dat)

# a build made with other coverage flags is made again
cov_flag_file = $(BUILD)/sim/$(1)/coverage.flags

$(BUILD)/sim/%/coverage.flags: FORCE
	@mkdir -p $(@D)
	@echo '$(COVERAGE)' | cmp -s - $@ || echo '$(COVERAGE)' > $@

.PHONY: coverage coverage-report

# every test with coverage on, then the report
coverage:
	@rm -f $(BUILD)/sim/*/*.status $(BUILD)/sim/*/*.dat
	-COVERAGE=1 $(MAKE) --no-print-directory -k -j $(JOBS) test-runs
	@$(MAKE) --no-print-directory coverage-report

# The data of every test is merged, a known failure's only if it left some, because a test that
# fails stops without writing it.
COV_DATA = $(foreach t,$(TESTS),$(t):$(BUILD)/sim/$(call build_of,$(t))/$(t).dat)

coverage-report:
	@mkdir -p $(COV_DIR)
	@status=0; files=; \
	for pair in $(COV_DATA); do \
		test=$${pair%%:*}; file=$${pair#*:}; \
		if [ -s "$$file" ]; then files="$$files $$file"; \
		elif awk -v t="$$test" '$$1 == t { found = 1 } END { exit !found }' dv/tests/known_failures.txt; then \
			echo "no coverage data from $$test, a known failure"; \
		else echo "FAIL no coverage data from $$test"; status=1; fi; \
	done; \
	[ -n "$$files" ] || { echo "FAIL no coverage data"; exit 1; }; \
	verilator_coverage -write $(COV_DIR)/merged.dat $$files > $(COV_DIR)/merge.log 2>&1 || \
		{ cat $(COV_DIR)/merge.log; echo "FAIL coverage merge"; exit 1; }; \
	dv/cov/report.py $(COV_DIR)/merged.dat rtl/lhn.f dv/cov/waivers.txt > $(COV_DIR)/report.txt || status=1; \
	cat $(COV_DIR)/report.txt; \
	exit $$status
