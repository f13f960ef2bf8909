# Balsam-OBB build and check targets.

BUILD ?= build
NPROC := $(shell nproc)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

CONFIGS := full pnr formal
cfg_define_full :=
cfg_define_pnr := +define+OB_CFG_PNR
cfg_define_formal := +define+OB_CFG_FORMAL
slang_define_full :=
slang_define_pnr := -DOB_CFG_PNR
slang_define_formal := -DOB_CFG_FORMAL

RTL_FILES := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' rtl/ob.f)

.PHONY: all ci lint elab test test-unit test-top synth synth-pnr synth-hot clean

all: ci

# The checks are independent, so they run side by side with their output
# kept together per target.
ci:
	$(MAKE) -j 6 --output-sync=target lint-full lint-pnr lint-formal elab test-unit test-top

# LINT
lint: $(addprefix lint-,$(CONFIGS))

lint-%:
	$(VERILATOR) --lint-only -Wall --top-module ob_top $(cfg_define_$*) -f rtl/ob.f
	$(SLANG) -q --top ob_top $(slang_define_$*) -I rtl $(RTL_FILES)


$(BUILD):
	mkdir -p $(BUILD)

lint-full lint-pnr lint-formal: | $(BUILD)

# ELABORATION
elab: | $(BUILD)
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab.txt -c syn/elab.tcl > $(BUILD)/elab.out
	grep -A12 'Number of cells' $(BUILD)/elab.txt | head -14

# SYNTHESIS (outside CI)
synth: | $(BUILD)
	$(MAKE) -C syn full BUILD=$(abspath $(BUILD))/syn

synth-pnr: | $(BUILD)
	$(MAKE) -C syn pnr BUILD=$(abspath $(BUILD))/syn

synth-hot: | $(BUILD)
	$(MAKE) -C syn hot BUILD=$(abspath $(BUILD))/syn

# TESTS
test: test-unit test-top

test-unit: | $(BUILD)
	dv/unit/run_units.sh $(BUILD)/unit

test-top: | $(BUILD)
	dv/tb/run_tests.sh $(BUILD)/top dv/checkers/checkers.f

clean:
	rm -rf $(BUILD)
