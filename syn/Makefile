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
abc_area_pnr_reduced := 0

# UNIT RUNS
# make unit UNIT=ob_cam CFG=full synthesizes one module alone with the same
# config and SDC, for a size that does not fit in one run. AREA=0 or 1
# overrides the ABC script of the configuration.
UNIT ?=
CFG ?= full
AREA ?= $(abc_area_$(CFG))
cfg_unit := $(CFG)
top_unit := $(UNIT)
hier_unit := 1
abc_area_unit := $(AREA)
name_unit := unit_$(CFG)_$(UNIT)
name_full := full
name_pnr := pnr
name_hot := hot

.PHONY: full pnr hot unit layout layout-unit

full pnr hot unit:
	test -n "$(top_$@)" || { echo "ERROR: UNIT is not set"; exit 1; }
	test -f $(RTL)/$(top_$@).v || { echo "ERROR: no $(top_$@).v in $(RTL)"; exit 1; }
	rm -rf $(BUILD)/$(name_$@)/rtl
	mkdir -p $(BUILD)/$(name_$@)
	cp -r $(RTL) $(BUILD)/$(name_$@)/rtl
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN)/config.mk OB_CFG=$(cfg_$@) \
	  OB_TOP=$(top_$@) OB_RTL=$(BUILD)/$(name_$@)/rtl WORK_HOME=$(BUILD)/$(name_$@) \
	  NUM_CORES=$(CORES) SYNTH_HIERARCHICAL=$(hier_$@) ABC_AREA=$(abc_area_$@) \
	  TMPDIR=/tmp synth
	OB_WORK=$(BUILD)/$(name_$@) OB_CFG=$(cfg_$@) OB_TOP=$(top_$@) \
	  PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 SDC_FILE=$(SYN)/ob_top.sdc \
	  sta -no_init -no_splash -exit $(SYN)/report.tcl > $(BUILD)/$(name_$@)/synth_report.txt \
	  || { cat $(BUILD)/$(name_$@)/synth_report.txt; exit 1; }
	cat $(BUILD)/$(name_$@)/synth_report.txt

# LAYOUT
# The layout configuration is laid out one module at a time, each through the
# whole stock flow with the same config and SDC, so every port of the module
# carries the SDC's delays. make layout-unit UNIT=ob_csr runs one module and
# make layout runs the list below, one after another. A unit past 40,000 cells
# is listed as unit:pnr_reduced and laid out at the reduced size that
# OB_CFG_PNR_REDUCED sets. RESUME=1 keeps the folder of an unfinished run and
# goes on from its last finished step.
LAYOUT_UNITS ?= ob_migr ob_csr ob_check ob_rebuild ob_pub ob_ingress ob_hzd \
                ob_hot_engine:pnr_reduced
LAYOUT_CFG ?= pnr
layout_dir = $(BUILD)/layout_$(LAYOUT_CFG)_$(UNIT)
layout_unit = $(word 1,$(subst :, ,$(1)))
layout_cfg = $(or $(word 2,$(subst :, ,$(1))),pnr)

layout:
	@fail=0; for run in $(LAYOUT_UNITS); do \
	  unit=$${run%%:*}; cfg=pnr; case $$run in *:*) cfg=$${run#*:};; esac; \
	  $(MAKE) --no-print-directory layout-unit UNIT=$$unit LAYOUT_CFG=$$cfg || fail=1; \
	done; \
	python3 $(SYN)/layout_report.py \
	  $(foreach r,$(LAYOUT_UNITS),$(BUILD)/layout_$(call layout_cfg,$(r))_$(call layout_unit,$(r))) \
	  || fail=1; \
	exit $$fail

layout-unit:
	test -n "$(UNIT)" || { echo "ERROR: UNIT is not set"; exit 1; }
	test -f $(RTL)/$(UNIT).v || { echo "ERROR: no $(UNIT).v in $(RTL)"; exit 1; }
ifeq ($(RESUME),)
	rm -rf $(layout_dir)
	mkdir -p $(layout_dir)
	cp -r $(RTL) $(layout_dir)/rtl
	git -C $(RTL) log -1 --format=%H -- . > $(layout_dir)/commit.txt 2>/dev/null || echo unknown > $(layout_dir)/commit.txt
	git -C $(RTL) status --porcelain -- . >> $(layout_dir)/commit.txt 2>/dev/null || true
else
	test -f $(layout_dir)/commit.txt || { echo "ERROR: no run to resume in $(layout_dir)"; exit 1; }
endif
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN)/config.mk OB_CFG=$(LAYOUT_CFG) \
	  OB_TOP=$(UNIT) OB_RTL=$(layout_dir)/rtl WORK_HOME=$(layout_dir) \
	  NUM_CORES=$(CORES) TMPDIR=/tmp finish
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN)/config.mk OB_CFG=$(LAYOUT_CFG) \
	  OB_TOP=$(UNIT) OB_RTL=$(layout_dir)/rtl WORK_HOME=$(layout_dir) \
	  NUM_CORES=$(CORES) TMPDIR=/tmp RUN_SCRIPT=$(SYN)/layout_timing.tcl RUN_LOG_NAME_STEM=7_layout_timing run \
	  > $(layout_dir)/timing_run.txt 2>&1 || { cat $(layout_dir)/timing_run.txt; exit 1; }
	python3 $(SYN)/layout_report.py $(layout_dir)
