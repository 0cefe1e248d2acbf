# Hierarchical Verilator build of the netlist, called from syn/pnr.mk with
#   VSIM_BLOCKS  the block list of dv/netlist/netlists.sh -b
#   VSIM_DIR     the build directory
#   VSIM_VERILATOR, VSIM_BLOCK_FLAGS, VSIM_TOP_FLAGS, VSIM_OPT (compiler optimization),
#   VSIM_MODELS (cell and macro models) and VSIM_TB (testbench files)
# The names differ from those of Verilator's makefiles, which see them as well.
#
# Every unit netlist and every shell below the top is verilated alone into a library, with
# only its own netlist, the wrappers of its children and the models, so that no process reads
# the whole netlist. This is the layout of Verilator's own --hierarchical build, whose
# children are each given every source file, which for this netlist needs more than 7 GB per
# process. The top is then built from the top shell, the testbench and the block wrappers.

TOP_BLOCK := $(shell awk '$$2 == "-" { print $$1 }' $(VSIM_BLOCKS))
SUB_BLOCKS := $(shell awk '$$2 != "-" { print $$1 }' $(VSIM_BLOCKS))

netlist_of = $(shell awk '$$1 == "$(1)" { print $$3 }' $(VSIM_BLOCKS))
children_of = $(shell awk '$$2 == "$(1)" { print $$1 }' $(VSIM_BLOCKS))
below = $(foreach child,$(call children_of,$(1)),$(child) $(call below,$(child)))
wrapper = $(VSIM_DIR)/V$(1)/$(1).sv
library = $(VSIM_DIR)/V$(1)/lib$(1).a
hier_args = $(foreach block,$(1),--hierarchical-block $(block),$(block))

OPT_ARGS := OPT_FAST=$(VSIM_OPT) OPT_SLOW=$(VSIM_OPT) OPT_GLOBAL=$(VSIM_OPT)

# wall time and the largest resident size of any one process of a step
TIMED := /usr/bin/time -f '%e s wall, %M kB peak' -o $(VSIM_DIR)

all: $(VSIM_DIR)/sim

# The hash of each netlist is rewritten only when it changes, so that a netlist read from
# another run is built again even if its file is older than the build.
define hash_rule
$(VSIM_DIR)/V$(1)/netlist.sum: $(VSIM_BLOCKS)
	@mkdir -p $$(@D)
	@sha1sum $(call netlist_of,$(1)) > $$@.new
	@if cmp -s $$@.new $$@; then rm $$@.new; else mv $$@.new $$@; fi
endef

$(foreach block,$(TOP_BLOCK) $(SUB_BLOCKS),$(eval $(call hash_rule,$(block))))

# verilate a block, then compile it into its library
define block_rules
$(call wrapper,$(1)): $(VSIM_DIR)/V$(1)/netlist.sum $(VSIM_MODELS) \
		$(foreach child,$(call children_of,$(1)),$(call wrapper,$(child)))
	@mkdir -p $(VSIM_DIR)/V$(1)
	$(TIMED)/V$(1)/verilate.time $(VSIM_VERILATOR) $(VSIM_BLOCK_FLAGS) --cc -Mdir $(VSIM_DIR)/V$(1) \
		--prefix V$(1) --mod-prefix V$(1) --top-module-encoded $(1) --lib-create $(1) --hierarchical-child 1 \
		$(call hier_args,$(1) $(call below,$(1))) $(VSIM_MODELS) \
		$(foreach child,$(call children_of,$(1)),$(call wrapper,$(child))) $(call netlist_of,$(1)) \
		> $(VSIM_DIR)/V$(1)/verilate.log 2>&1 || { tail -20 $(VSIM_DIR)/V$(1)/verilate.log; exit 1; }

$(call library,$(1)): $(call wrapper,$(1))
	$(TIMED)/V$(1)/compile.time $(MAKE) -C $(VSIM_DIR)/V$(1) -f V$(1).mk VM_PREFIX=V$(1) $(OPT_ARGS) \
		> $(VSIM_DIR)/V$(1)/compile.log 2>&1 || { tail -20 $(VSIM_DIR)/V$(1)/compile.log; exit 1; }
endef

$(foreach block,$(SUB_BLOCKS),$(eval $(call block_rules,$(block))))

# Verilator's makefile of the top includes this file for the libraries to merge, whose paths
# must be relative to the build directory.
$(VSIM_DIR)/Vtb_top_hier.mk: $(VSIM_BLOCKS)
	echo 'VM_HIER_LIBS := $(foreach block,$(SUB_BLOCKS),V$(block)/lib$(block).a)' > $@

$(VSIM_DIR)/sim: $(foreach block,$(SUB_BLOCKS),$(call library,$(block))) $(VSIM_DIR)/Vtb_top_hier.mk \
		$(VSIM_DIR)/V$(TOP_BLOCK)/netlist.sum $(VSIM_MODELS) $(VSIM_TB)
	$(TIMED)/build.time $(VSIM_VERILATOR) $(VSIM_TOP_FLAGS) --top-module tb_top -Mdir $(VSIM_DIR) -o sim \
		--threads 1 -MAKEFLAGS "$(OPT_ARGS)" $(call hier_args,$(SUB_BLOCKS)) $(VSIM_MODELS) \
		$(foreach child,$(call children_of,$(TOP_BLOCK)),$(call wrapper,$(child))) \
		$(call netlist_of,$(TOP_BLOCK)) $(VSIM_TB) > $(VSIM_DIR)/build.log 2>&1 || \
		{ tail -40 $(VSIM_DIR)/build.log; exit 1; }

.PHONY: all
