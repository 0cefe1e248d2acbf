BUILD ?= build
SEEDS ?= 1
JOBS ?= 2
MUTANTS ?= 1
# make ci builds every test with coverage and reports it
CI_COVERAGE ?= 1
VERILATOR ?= verilator
# a debug build may use SIM_OPT=-O0, which compiles about twice as fast and runs up to six
# times slower
SIM_OPT ?= -O1
# builds whose tests run long enough to repay the -O1 compile; the others compile at -O0
SIM_OPT_BUILDS ?= trk top
# builds whose test processes compile at -O0 whatever the rest (see split_build)
SPLIT_OPT_BUILDS ?= top
TEST_TIMEOUT ?= 1800
MUTANT_TABLE := dv/mutants/mutants.tsv
# functions are inlined late, so that each test task is not expanded into one huge function
VFLAGS_COMMON := --binary --timing --timescale 1ns/1ps --assert -Wall -Wno-fatal -Wno-DECLFILENAME \
	-Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Irtl -Idv --x-assign unique --x-initial unique -O2 \
	-fno-inline-funcs-eager
VFLAGS := $(VFLAGS_COMMON) -j $(JOBS)

TESTS :=
-include $(wildcard dv/unit/*/unit.mk)
include dv/tests/tests.mk
# coverage, formal and layout targets, each in a file of its own
-include dv/cov/cov.mk dv/formal/formal.mk syn/pnr.mk

RTL_FILES := $(shell sed -e 's/\#.*//' rtl/lhn.f 2>/dev/null)

# wall-clock, user and system seconds of one target, kept in $(BUILD)/times
TIMES = $(abspath $(BUILD))/times
timed = /usr/bin/time -f '%e %U %S' -o $(TIMES)/$(1).time

.PHONY: all ci ci-runs ci-times lint elab test test-runs sim simbuild builds test-files protocol \
	protocol-runs ci-top mutants mutant-runs mutant-proofs proof-runs proof-report synth clean FORCE

all: lint elab test

# builds with coverage, tests, model runs, mutants and proofs as targets of one make, so that
# they share one job limit, then every result and the coverage report
ci:
	@mkdir -p $(BUILD)
	@rm -rf $(BUILD)/ci.status $(BUILD)/sim/*/*.status $(BUILD)/sim/*/*.dat $(BUILD)/protocol $(BUILD)/eqy \
		$(BUILD)/mutants $(BUILD)/formal $(BUILD)/times $(COV_DIR)
	$(if $(filter 1,$(CI_COVERAGE)),COVERAGE=1) $(MAKE) --no-print-directory -k -j $(JOBS) ci-runs \
		> $(BUILD)/ci.log 2>&1; echo $$? > $(BUILD)/ci.status
	@cat $(BUILD)/ci.log
	@status=$$(cat $(BUILD)/ci.status); [ "$$status" = 0 ] || status=1; \
	dv/protocol/run.sh --report $(BUILD)/protocol || status=1; \
	$(MAKE) --no-print-directory -s formal-report || status=1; \
	if [ "$(MUTANTS)" = 1 ]; then \
		$(MAKE) --no-print-directory -s proof-report || status=1; \
		dv/mutants/run.sh report $(MUTANT_TABLE) $(BUILD)/mutants || status=1; \
	else \
		echo "mutants and their proofs not run (MUTANTS=0)"; \
	fi; \
	if [ "$(CI_COVERAGE)" = 1 ]; then \
		$(MAKE) --no-print-directory -s coverage-report || status=1; \
	else \
		echo "coverage not measured (CI_COVERAGE=0)"; \
	fi; \
	$(MAKE) --no-print-directory -s ci-times; \
	dv/run_tests.sh $(BUILD) $(TESTS) || status=1; \
	exit $$status

# processor time of every timed target, the largest first; the last line of each file is the
# one written by time, after its note on a non-zero exit status
ci-times:
	@for file in $(TIMES)/*.time; do \
		printf '%s %s\n' "$$(basename $$file .time)" "$$(tail -1 $$file)"; \
	done | awk 'NF != 4 || $$2 !~ /^[0-9.]+$$/ { print "FAIL unparsed time: " $$0; bad = 1; next } \
		{ cpu = $$3 + $$4; total += cpu; n++; line[n] = sprintf("%8.1f %8.1f  %s", cpu, $$2, $$1) } \
		END { printf "processor time of %d targets: %.0f s\n", n, total; \
			print "     cpu     wall  target"; fflush(); \
			for (i = 1; i <= n; i++) print line[i] | "sort -rn | head -15"; exit bad }'

# verilator and slang over the shipped build
lint:
	@mkdir -p $(TIMES)
	$(call timed,lint_verilator) $(VERILATOR) --lint-only -Wall -Irtl --top-module lhn_top -f rtl/lhn.f
	$(call timed,lint_slang) slang --lint-only -Irtl --top lhn_top -f rtl/lhn.f
	$(call timed,lint_verible) verible-verilog-lint --rules_config rtl/verible.rules $(RTL_FILES)

# yosys elaboration: latches, loops, undriven and multiply driven nets
elab:
	mkdir -p $(BUILD)/elab $(TIMES)
	TMPDIR=/tmp $(call timed,elab) yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# ASAP7 synthesis and slow-corner timing, outside continuous integration
synth:
	syn/synth.sh $(SYN_TOP)

# simulation builds, one for each build directory, made from the first test that names it
build_of = $(or $($(1)_BUILD),$(1))
SIM_DIRS := $(sort $(foreach t,$(TESTS),$(call build_of,$(t))))
first_test = $(firstword $(foreach t,$(TESTS),$(if $(filter $(1),$(call build_of,$(t))),$(t))))
sim_opt = $(if $(filter $(SIM_OPT_BUILDS),$(1)),$(SIM_OPT),-O0)

# The Verilator runtime is compiled once for each optimization and copied into every build,
# where make is told not to remake it. Its directory is named by a checksum of the flags and
# the Verilator and compiler versions, so that a change of any compiles it again.
RUNTIME ?= $(abspath $(BUILD))/runtime
RUNTIME_OBJS := verilated.o verilated_timing.o verilated_threads.o
RUNTIME_KEY := $(firstword $(shell { echo '$(VFLAGS_COMMON)'; $(VERILATOR) --version; \
	c++ --version; } | cksum))
runtime_dir = $(RUNTIME)/$(subst -,,$(1))-$(RUNTIME_KEY)

$(RUNTIME)/%-$(RUNTIME_KEY)/stamp:
	@mkdir -p $(@D) $(TIMES)
	@echo 'module lhn_runtime; initial #1 $$finish; endmodule' > $(@D)/lhn_runtime.sv
	$(call timed,runtime_$*) $(VERILATOR) $(VFLAGS) -CFLAGS -$* --top-module lhn_runtime \
		-Mdir $(@D) -o sim $(@D)/lhn_runtime.sv > $(@D)/build.log 2>&1 || \
		{ tail -20 $(@D)/build.log; exit 1; }
	@touch $@

define sim_build
$(BUILD)/sim/$(1)/sim: $$($(2)_FILES) Makefile $$(call cov_flag_file,$(1)) | \
		$$(call runtime_dir,$$(call sim_opt,$(1)))/stamp
	@mkdir -p $$(@D) $$(TIMES)
	@cp $$(RUNTIME_OBJS:%=$$(call runtime_dir,$$(call sim_opt,$(1)))/%) $$(@D)/
	$$(call timed,build_$(1)) $$(VERILATOR) $$(VFLAGS) $$(COV_VFLAGS) -CFLAGS $$(call sim_opt,$(1)) \
		-MAKEFLAGS "$$(RUNTIME_OBJS:%=-o %)" --top-module $$($(2)_TOP) \
		-Mdir $$(@D) -o sim $$($(2)_FILES) > $$(@D)/build.log 2>&1 || \
		{ tail -40 $$(@D)/build.log; echo "RESULT $(2) FAIL build"; exit 1; }
endef

# The test processes of the top-level testbench are coroutines of up to 90,000 lines, on which
# gcc -O1 runs for more than 15 minutes, so every C++ file that holds a process of an initial
# block compiles at -O0, with the precompiled header made at -O0, and the design, models and
# checkers at the build's optimization. Files are not grouped, so that no group mixes the two.
split_o0 = grep -l '^VlCoroutine [A-Za-z0-9_]*___eval_initial__' *.cpp | sed 's/\.cpp$$/.o/' | \
	awk -v opt=$(1) 'BEGIN { print "OPT_FAST = " opt; print "OPT_SLOW = -O0"; print "OPT_GLOBAL = -O0" } \
		{ print $$0 ": private OPT_FAST = -O0"; print $$0 ": private VK_PCH_I_FAST = $$(VK_PCH_I_SLOW)"; \
		print $$0 ": $$(VK_PCH_H).slow.gch" }' > split_opt.mk

define split_build
$(BUILD)/sim/$(1)/sim: $$($(2)_FILES) Makefile $$(call cov_flag_file,$(1)) | $$(call runtime_dir,-O0)/stamp
	@mkdir -p $$(@D) $$(TIMES)
	@cp $$(RUNTIME_OBJS:%=$$(call runtime_dir,-O0)/%) $$(@D)/
	$$(call timed,build_$(1)) $$(VERILATOR) $$(filter-out --binary,$$(VFLAGS)) $$(COV_VFLAGS) --cc --exe --main \
		--output-groups 0 --top-module $$($(2)_TOP) -Mdir $$(@D) -o sim $$($(2)_FILES) \
		> $$(@D)/build.log 2>&1 || \
		{ tail -40 $$(@D)/build.log; echo "RESULT $(2) FAIL build"; exit 1; }
	cd $$(@D) && $$(call split_o0,$$(call sim_opt,$(1))) && \
		$$(call timed,build_$(1)_cc) $$(MAKE) --no-print-directory -f V$$($(2)_TOP).mk \
		-f split_opt.mk -j $$(JOBS) $$(RUNTIME_OBJS:%=-o %) >> build.log 2>&1 || \
		{ tail -40 build.log; echo "RESULT $(2) FAIL build"; exit 1; }
endef

$(foreach d,$(SIM_DIRS),$(eval $(call $(if $(filter $(SPLIT_OPT_BUILDS),$(d)),split_build,sim_build),$(d),$(call first_test,$(d)))))

# one test run beside its build, its log and status (0 for a pass) in the build directory
define sim_run
$(BUILD)/sim/$(call build_of,$(1))/$(1).status: $(BUILD)/sim/$(call build_of,$(1))/sim FORCE
	@mkdir -p $$(TIMES) && cd $$(@D) && rm -f $(1).dat && $$(call timed,test_$(1)) timeout $(TEST_TIMEOUT) \
		./sim $$($(1)_ARGS) +verilator+rand+reset+2 \
		+verilator+seed+$(SEEDS) $(call cov_args,$(1)) > $(1).log 2>&1; rc=$$$$?; \
		[ $$$$rc -eq 124 ] && echo "time-out after $(TEST_TIMEOUT) s" >> $(1).log; \
		[ $$$$rc -ne 124 ] && grep -q "^RESULT $(1) PASS" $(1).log; echo $$$$? > $(1).status
endef

$(foreach t,$(TESTS),$(eval $(call sim_run,$(t))))

status_of = $(BUILD)/sim/$(call build_of,$(1))/$(1).status

# tests on the build that most tests share start first, the longest (by their processor time
# in this flow) at their head
TOP_TESTS := $(foreach t,$(TESTS),$(if $(filter tb_top,$($(t)_TOP)),$(t)))
top_named = $(foreach t,$(TOP_TESTS),$(if $(findstring $(1),$(t)),$(t)))
LONG_TESTS := $(call top_named,_quota_step_) $(call top_named,_mix_) $(call top_named,_hot_line_) $(call top_named,_walk_) $(call top_named,_load_changes_) \
	$(call top_named,_ecc_random_) $(call top_named,_load_) $(call top_named,_hot_set) \
	$(call top_named,_random_)
TOP_ORDER := $(LONG_TESTS) $(filter-out $(LONG_TESTS),$(TOP_TESTS))
TEST_ORDER := $(TOP_ORDER) $(filter-out $(TOP_TESTS),$(TESTS))

# one test: make sim T=name
sim: simbuild
	@rm -f $(call status_of,$(T))
	@$(MAKE) --no-print-directory $(call status_of,$(T))
	@tail -20 $(BUILD)/sim/$(call build_of,$(T))/$(T).log
	@test "$$(cat $(call status_of,$(T)))" = 0

simbuild:
	@test -n "$(T)" || { echo "usage: make sim T=<test>"; exit 2; }
	@test -n "$($(T)_TOP)" || { echo "RESULT $(T) FAIL unknown test"; exit 2; }
	mkdir -p $(BUILD)/sim/$(call build_of,$(T))
	flock $(BUILD)/sim/$(call build_of,$(T))/.lock $(MAKE) --no-print-directory \
		$(BUILD)/sim/$(call build_of,$(T))/sim

# each test with its build directory, or with its source files, one test a line
builds:
	@$(foreach t,$(TESTS),echo $(t) $(call build_of,$(t));)

test-files:
	@$(foreach t,$(TESTS),echo $(t) $($(t)_FILES);)

# every test, counted
test:
	@rm -f $(BUILD)/sim/*/*.status
	-$(MAKE) --no-print-directory -k -j $(JOBS) test-runs
	dv/run_tests.sh $(BUILD) $(TESTS)

test-runs: $(foreach t,$(TEST_ORDER),$(call status_of,$(t)))

# rumur runs, one target each. Runs that must pass explore every state and start first, the
# pipeline model ahead because its state space is the largest.
PROTOCOL_RUNS := $(shell awk '$$1 == "check" && NF > 2 { print $$2 }' dv/protocol/run.sh)
PROTOCOL_PASS := $(shell awk '$$1 == "check" && $$4 == "pass" { print $$2 }' dv/protocol/run.sh)
PROTOCOL_ORDER := $(filter pipe_%,$(PROTOCOL_PASS)) $(filter-out pipe_%,$(PROTOCOL_PASS))
PROTOCOL_ORDER += $(filter-out $(PROTOCOL_PASS),$(PROTOCOL_RUNS))

protocol:
	@rm -rf $(BUILD)/protocol
	-$(MAKE) --no-print-directory -k -j $(JOBS) protocol-runs
	dv/protocol/run.sh --report $(BUILD)/protocol

protocol-runs: $(PROTOCOL_ORDER:%=$(BUILD)/protocol/%.status)

$(BUILD)/protocol/%.status: FORCE
	@mkdir -p $(TIMES)
	@$(call timed,protocol_$*) dv/protocol/run.sh $(BUILD)/protocol $* > /dev/null

# planted faults in copies of the source, from the mutant table; a fault whose test runs on
# the top-level build starts first and compiles with JOBS jobs, because that build is the
# longest
MUTANT_ROWS := $(shell awk -F'\t' '!/^\#/ && NF >= 6 { print $$1 "=" $$6 }' $(MUTANT_TABLE))
MUTANT_TOP := $(foreach r,$(MUTANT_ROWS),$(if $(filter $(TOP_TESTS),$(lastword $(subst =, ,$(r)))),$(firstword $(subst =, ,$(r)))))
MUTANT_ORDER := $(MUTANT_TOP) $(filter-out $(MUTANT_TOP),$(foreach r,$(MUTANT_ROWS),$(firstword $(subst =, ,$(r)))))

mutants: mutant-proofs
	@rm -rf $(BUILD)/mutants
	-$(MAKE) --no-print-directory -k -j $(JOBS) mutant-runs
	dv/mutants/run.sh report $(MUTANT_TABLE) $(BUILD)/mutants

mutant-runs: $(MUTANT_ORDER:%=$(BUILD)/mutants/%/result)

$(BUILD)/mutants/%/result: FORCE | $(call runtime_dir,-O0)/stamp
	@mkdir -p $(TIMES)
	@RUNTIME=$(RUNTIME) MUTANT_JOBS=$(if $(filter $*,$(MUTANT_TOP)),$(JOBS),1) COVERAGE=0 \
		$(call timed,mutant_$*) dv/mutants/run.sh run $(MUTANT_TABLE) $(BUILD)/mutants $*

# formal runs for surviving mutants, one sby file each, every run must end in its expected status
PROOFS := $(basename $(notdir $(wildcard dv/mutants/eqy/*.sby)))

mutant-proofs:
	@rm -rf $(BUILD)/eqy
	-$(MAKE) --no-print-directory -k -j $(JOBS) proof-runs
	@$(MAKE) --no-print-directory -s proof-report

proof-runs: $(PROOFS:%=$(BUILD)/eqy/%.status)

$(BUILD)/eqy/%.status: FORCE
	@mkdir -p $(@D) $(TIMES)
	@cd dv/mutants/eqy && TMPDIR=/tmp $(call timed,proof_$*) timeout 1800 \
		sby -f -d $(abspath $(@D))/$* $*.sby \
		> $(abspath $(@D))/$*.log 2>&1; echo $$? > $(abspath $@)

proof-report:
	@status=0; \
	for id in $(PROOFS); do \
		if [ "$$(cat $(BUILD)/eqy/$$id.status 2> /dev/null)" = 0 ]; then \
			echo "$$id $$(tail -1 $(BUILD)/eqy/$$id.log | sed 's/.*DONE/DONE/')"; \
		else \
			echo "FAIL $$id: $$(tail -1 $(BUILD)/eqy/$$id.log 2> /dev/null || echo no result)"; \
			status=1; \
		fi; \
	done; \
	[ -n "$(PROOFS)" ] || { echo "FAIL no proof files"; status=1; }; \
	exit $$status

# everything that continuous integration runs. Make starts every target that it can before it
# looks again at those whose prerequisites were busy, so the top-level tests have a make of
# their own, which shares the job limit and starts them as soon as their build is done. The
# model runs take minutes each and start next, then the formal proofs.
CI_TOP := $(foreach t,$(TOP_ORDER),$(call status_of,$(t)))
CI_RUNS := ci-top $(PROTOCOL_ORDER:%=$(BUILD)/protocol/%.status) $(FORMAL_CI_RUNS)
ifeq ($(MUTANTS),1)
CI_TOP += $(MUTANT_TOP:%=$(BUILD)/mutants/%/result)
CI_RUNS += $(PROOFS:%=$(BUILD)/eqy/%.status)
endif
CI_RUNS += $(foreach t,$(filter-out $(TOP_TESTS),$(TESTS)),$(call status_of,$(t)))
ifeq ($(MUTANTS),1)
CI_RUNS += $(filter-out $(MUTANT_TOP:%=$(BUILD)/mutants/%/result),$(MUTANT_ORDER:%=$(BUILD)/mutants/%/result))
endif
CI_RUNS += lint elab

ci-runs: $(CI_RUNS)

ci-top:
	$(MAKE) --no-print-directory $(CI_TOP)

FORCE:

clean:
	rm -rf build
