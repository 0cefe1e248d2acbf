BUILD ?= build
SEEDS ?= 1
JOBS ?= 2
MUTANTS ?= 1
VERILATOR ?= verilator
# a debug build may use SIM_OPT=-O0, which compiles several times faster and runs slower
SIM_OPT ?= -O1
# functions are inlined late, so that each test task is not expanded into one huge function
VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
	-Wno-UNUSEDPARAM -Irtl -Idv -j $(JOBS) --x-assign unique --x-initial unique -O2 \
	-fno-inline-funcs-eager -CFLAGS $(SIM_OPT)

TESTS :=
-include $(wildcard dv/unit/*/unit.mk)
-include dv/tests/tests.mk

RTL_FILES := $(shell sed -e 's/\#.*//' rtl/lhn.f 2>/dev/null)

.PHONY: all ci lint elab test sim simbuild builds test-files protocol mutants mutant-proofs synth clean

all: lint elab test

# what continuous integration runs: the protocol models and the mutants run beside the
# tests, and the test count is printed last
ci: lint elab
	mkdir -p $(BUILD)
	rm -f $(BUILD)/protocol.status $(BUILD)/mutants.status $(BUILD)/test.status
	{ $(MAKE) --no-print-directory protocol > $(BUILD)/protocol.log 2>&1; \
		echo $$? > $(BUILD)/protocol.status; } & \
	if [ "$(MUTANTS)" = 1 ]; then \
		{ $(MAKE) --no-print-directory mutants > $(BUILD)/mutants.log 2>&1; \
			echo $$? > $(BUILD)/mutants.status; } & \
	else \
		echo "mutants not run (MUTANTS=0)" > $(BUILD)/mutants.log; echo 0 > $(BUILD)/mutants.status; \
	fi; \
	$(MAKE) --no-print-directory test > $(BUILD)/test.log 2>&1; \
	echo $$? > $(BUILD)/test.status; wait; \
	cat $(BUILD)/protocol.log $(BUILD)/mutants.log $(BUILD)/test.log; \
	for part in protocol mutants test; do \
		test "$$(cat $(BUILD)/$$part.status)" = 0 || exit 1; \
	done

# verilator and slang over the shipped build
lint:
	$(VERILATOR) --lint-only -Wall -Irtl --top-module lhn_top -f rtl/lhn.f
	slang --lint-only -Irtl --top lhn_top -f rtl/lhn.f
	verible-verilog-lint --rules_config rtl/verible.rules $(RTL_FILES)

# yosys elaboration: latches, loops, undriven and multiply driven nets
elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# ASAP7 synthesis and slow-corner timing, outside continuous integration
synth:
	syn/synth.sh $(SYN_TOP)

protocol:
	dv/protocol/run.sh $(BUILD)/protocol

# one test: make sim T=name
SIMDIR = $(BUILD)/sim/$(or $($(T)_BUILD),$(T))

sim: simbuild
	cd $(SIMDIR) && ./sim $($(T)_ARGS) +verilator+rand+reset+2 +verilator+seed+$(SEEDS) > $(T).log 2>&1; \
		status=$$?; tail -20 $(T).log; exit 0
	@grep -q "^RESULT $(T) PASS" $(SIMDIR)/$(T).log

simbuild:
	@test -n "$(T)" || { echo "usage: make sim T=<test>"; exit 2; }
	@test -n "$($(T)_TOP)" || { echo "RESULT $(T) FAIL unknown test"; exit 2; }
	mkdir -p $(SIMDIR)
	flock $(SIMDIR)/.lock $(MAKE) --no-print-directory $(SIMDIR)/sim T=$(T)

$(SIMDIR)/sim: $($(T)_FILES) Makefile
	$(VERILATOR) $(VFLAGS) --top-module $($(T)_TOP) -Mdir $(SIMDIR) \
		-o sim $($(T)_FILES) > $(SIMDIR)/build.log 2>&1 || \
		{ tail -40 $(SIMDIR)/build.log; echo "RESULT $(T) FAIL build"; exit 1; }

# each test with its build directory, or with its source files, one test a line
builds:
	@$(foreach t,$(TESTS),echo $(t) $(or $($(t)_BUILD),$(t));)

test-files:
	@$(foreach t,$(TESTS),echo $(t) $($(t)_FILES);)

# every test, counted
test:
	JOBS=$(JOBS) dv/run_tests.sh $(BUILD) $(TESTS)

# planted faults in copies of the source, from the table dv/mutants/mutants.tsv
mutants: mutant-proofs
	JOBS=$(JOBS) dv/mutants/run.sh dv/mutants/mutants.tsv $(BUILD)/mutants

# formal runs for surviving mutants, one sby file each, every run must end in its expected status
mutant-proofs:
	mkdir -p $(BUILD)/eqy
	cd dv/mutants/eqy && ls *.sby | xargs -P $(JOBS) -I{} sh -c 'id=$$(basename {} .sby); \
		TMPDIR=/tmp timeout 1800 sby -f -d $(abspath $(BUILD))/eqy/$$id {} > $(abspath $(BUILD))/eqy/$$id.log 2>&1; \
		rc=$$?; echo "$$id $$(tail -1 $(abspath $(BUILD))/eqy/$$id.log | sed "s/.*DONE/DONE/")"; exit $$(( rc != 0 ))'

clean:
	rm -rf build
