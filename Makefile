BUILD ?= build
SEEDS ?= 1
JOBS ?= 2
PARALLEL ?= 1
VERILATOR ?= verilator
VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
	-Wno-UNUSEDPARAM -Irtl -Idv -j $(JOBS) --x-assign unique --x-initial unique -O2 \
	-CFLAGS -O1

TESTS :=
-include $(wildcard dv/unit/*/unit.mk)
-include dv/tests/tests.mk

RTL_FILES := $(shell sed -e 's/\#.*//' rtl/lhn.f 2>/dev/null)

.PHONY: all ci lint elab test sim simbuild protocol synth clean

all: lint elab test

# what continuous integration runs: the protocol models run beside the tests,
# and the test count is printed last
ci: lint elab
	mkdir -p $(BUILD)
	{ $(MAKE) --no-print-directory protocol > $(BUILD)/protocol.log 2>&1; \
		echo $$? > $(BUILD)/protocol.status; } & \
	$(MAKE) --no-print-directory test > $(BUILD)/test.log 2>&1; \
	echo $$? > $(BUILD)/test.status; wait; \
	cat $(BUILD)/protocol.log; cat $(BUILD)/test.log; \
	test "$$(cat $(BUILD)/protocol.status)" = 0 && test "$$(cat $(BUILD)/test.status)" = 0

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

sim:
	@test -n "$(T)" || { echo "usage: make sim T=<test>"; exit 2; }
	@test -n "$($(T)_TOP)" || { echo "RESULT $(T) FAIL unknown test"; exit 2; }
	mkdir -p $(SIMDIR)
	flock $(SIMDIR)/.lock $(MAKE) --no-print-directory simbuild T=$(T)
	cd $(SIMDIR) && ./sim $($(T)_ARGS) +verilator+rand+reset+2 +verilator+seed+$(SEEDS) > $(T).log 2>&1; \
		status=$$?; tail -20 $(T).log; exit 0
	@grep -q "^RESULT $(T) PASS" $(SIMDIR)/$(T).log

simbuild: $(SIMDIR)/sim

$(SIMDIR)/sim: $($(T)_FILES) Makefile
	$(VERILATOR) $(VFLAGS) --top-module $($(T)_TOP) -Mdir $(SIMDIR) \
		-o sim $($(T)_FILES) > $(SIMDIR)/build.log 2>&1 || \
		{ tail -40 $(SIMDIR)/build.log; echo "RESULT $(T) FAIL build"; exit 1; }

# every test, counted
test:
	PARALLEL=$(PARALLEL) dv/run_tests.sh $(BUILD) $(TESTS)

clean:
	rm -rf build
