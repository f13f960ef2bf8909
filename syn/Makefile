FLOW_HOME ?= /opt/orfs/flow
BUILD ?= $(abspath ../build)/syn
CORES ?= 4
SYN := $(abspath .)
RTL := $(abspath ../rtl)

hier_full := 0
hier_pnr := 1

.PHONY: full pnr

full pnr:
	rm -rf $(BUILD)/$@/rtl
	mkdir -p $(BUILD)/$@
	cp -r $(RTL) $(BUILD)/$@/rtl
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN)/config.mk OB_CFG=$@ \
	  OB_RTL=$(BUILD)/$@/rtl WORK_HOME=$(BUILD)/$@ NUM_CORES=$(CORES) \
	  SYNTH_HIERARCHICAL=$(hier_$@) TMPDIR=/tmp synth
	OB_WORK=$(BUILD)/$@ OB_CFG=$@ PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 \
	  SDC_FILE=$(SYN)/ob_top.sdc sta -no_init -no_splash -exit $(SYN)/report.tcl \
	  > $(BUILD)/$@/synth_report.txt
	cat $(BUILD)/$@/synth_report.txt
