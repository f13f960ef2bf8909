FLOW_HOME ?= /opt/orfs/flow
BUILD ?= $(abspath ../build)/syn
CORES ?= 2
SYN := $(abspath .)
RTL ?= $(abspath ../rtl)

# TARGETS
# Each target names its configuration, its top module and whether units are
# kept as separate modules through synthesis.
cfg_full := full
cfg_pnr := pnr
cfg_hot := pnr
top_full := ob_top
top_pnr := ob_top
top_hot := ob_hot_engine
hier_full := 1
hier_pnr := 1
hier_hot := 1

# ABC SCRIPT
# The full size is mapped with the flow's area script, because the speed
# script spent over 27 minutes on the 256-entry CAM alone without finishing.
abc_area_full := 1
abc_area_pnr := 0
abc_area_hot := 0

.PHONY: full pnr hot

full pnr hot:
	test -f $(RTL)/$(top_$@).v || { echo "ERROR: no $(top_$@).v in $(RTL)"; exit 1; }
	rm -rf $(BUILD)/$@/rtl
	mkdir -p $(BUILD)/$@
	cp -r $(RTL) $(BUILD)/$@/rtl
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN)/config.mk OB_CFG=$(cfg_$@) \
	  OB_TOP=$(top_$@) OB_RTL=$(BUILD)/$@/rtl WORK_HOME=$(BUILD)/$@ \
	  NUM_CORES=$(CORES) SYNTH_HIERARCHICAL=$(hier_$@) ABC_AREA=$(abc_area_$@) \
	  TMPDIR=/tmp synth
	OB_WORK=$(BUILD)/$@ OB_CFG=$(cfg_$@) OB_TOP=$(top_$@) \
	  PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 SDC_FILE=$(SYN)/ob_top.sdc \
	  sta -no_init -no_splash -exit $(SYN)/report.tcl > $(BUILD)/$@/synth_report.txt \
	  || { cat $(BUILD)/$@/synth_report.txt; exit 1; }
	cat $(BUILD)/$@/synth_report.txt
