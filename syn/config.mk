# Erinys-JET layout configuration, one unit or block at a time
#
# make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=syn/config.mk ERY_TOP=ery_olr ERY_NETLIST=path/ery_olr.v

ERY_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
ERY_TOP ?= ery_l1calo
ERY_NETLIST ?= $(ERY_ROOT)/build/impl/$(ERY_TOP)/synth/$(ERY_TOP).v
ERY_UTILIZATION ?= 0.45
ERY_EMPTY :=
ERY_SPACE := $(ERY_EMPTY) $(ERY_EMPTY)

# Design
export PLATFORM = asap7
export DESIGN_NAME = $(ERY_TOP)
export DESIGN_NICKNAME = $(ERY_TOP)
export SYNTH_NETLIST_FILES = $(ERY_NETLIST)
export VERILOG_FILES = $(ERY_NETLIST)
export SDC_FILE = $(ERY_ROOT)/syn/ery_l1calo.sdc

# RAM macros
ERY_MACROS = fakeram7_64x256 fakeram7_256x256 fakeregfile_64x64 fakeram7_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(ERY_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ERY_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# The units have thousands of port bits and little logic, so the die is sized for whichever
# needs more room, the cells at ERY_UTILIZATION or the pins at two tracks each.
# The flow reads this file again in each of its nested makes, about 30 times a run, and
# sizing a large netlist takes seconds each time. The boxes are therefore kept in the work
# folder after the first sizing. The flow unsets the variables of this file in its nested
# makes, so a file is used rather than the environment.
ERY_BOX_FILE = $(or $(WORK_HOME),.)/die_boxes.txt
ERY_BOXES := $(subst |, ,$(subst $(ERY_SPACE),_,$(shell test -s $(ERY_BOX_FILE) || \
	python3 $(ERY_ROOT)/syn/die_size.py --netlist $(ERY_NETLIST) --top $(ERY_TOP) \
	--platform $(FLOW_HOME)/platforms/asap7 --lef $(ADDITIONAL_LEFS) \
	--utilization $(ERY_UTILIZATION) > $(ERY_BOX_FILE); cat $(ERY_BOX_FILE))))
export DIE_AREA := $(subst _, ,$(word 1,$(ERY_BOXES)))
export CORE_AREA := $(subst _, ,$(word 2,$(ERY_BOXES)))
export PLACE_DENSITY_LB_ADDON = 0.20

# Hold margin
# Detailed routing moved short output paths by up to 9 ps at the fast corner after the last
# hold repair (ery_seed), and the flow does not repair timing after it. Hold repair therefore
# aims 15 ps past zero, so that the routed layout keeps non-negative hold slack.
export HOLD_SLACK_MARGIN = 15

# Hooks
export PRE_CTS_TCL = $(ERY_ROOT)/syn/pre_cts.tcl
export POST_CTS_TCL = $(ERY_ROOT)/syn/post_cts.tcl

# Run
export NUM_CORES ?= $(shell nproc)
