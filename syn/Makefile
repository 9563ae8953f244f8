SHELL := /bin/bash
export TMPDIR ?= /tmp

ifeq ($(strip $(FLOW_HOME)),)
$(error FLOW_HOME must point at the OpenROAD flow scripts)
endif

SYN_TOP ?= ywm_dot_array
SYN_PARAMS ?=
SYN_VARIANT ?= base
NUM_CORES ?= 4
WORK := $(CURDIR)/work

FLOW := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(WORK) \
	DESIGN_NAME=$(SYN_TOP) FLOW_VARIANT=$(SYN_VARIANT) NUM_CORES=$(NUM_CORES) \
	VERILOG_TOP_PARAMS="$(SYN_PARAMS)"
REPORT := $(WORK)/reports/asap7/$(SYN_TOP)/$(SYN_VARIANT)/stage_timing.rpt

.PHONY: synth synth-unit timing clean

# Full 8 x 8 array
synth:
	$(FLOW) synth
	$(MAKE) timing

# One dot unit, for quick turnaround on stage timing
synth-unit:
	$(MAKE) synth SYN_TOP=ywm_dot_unit

timing:
	$(FLOW) run RUN_SCRIPT=$(CURDIR)/stage_timing.tcl RUN_LOG_NAME_STEM=stage_timing \
		STAGE_REPORT=$(REPORT)
	@echo "stage timing written to $(REPORT)"
	@grep -E "^(stage|worst)" $(REPORT)

clean:
	rm -rf $(WORK)
