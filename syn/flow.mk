# Synthesis and layout targets

IMPL ?= $(BUILD)/impl
IMPL_CORES ?= $(JOBS)
SDC ?= syn/ery_l1calo.sdc
GATE_CASE ?= basic_n3
GL_GATE_CASE ?= gl_basic
PRE_GATE_CASE ?= pre_basic
EQ_BUDGET_S ?= 3600

ASAP7_LIB = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS = $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS = $(ASAP7_LIB)/fakeram7_64x256.lib \
	$(ASAP7_LIB)/fakeram7_256x256.lib \
	$(ASAP7_LIB)/fakeregfile_64x64.lib \
	$(ASAP7_LIB)/fakeram7_128x64.lib
SYNTH_LIBS = $(SLOW_LIBS) $(MACRO_LIBS)

# Layout tops, largest first, each laid out on its own
# ery_sort_eg and ery_sort_tau are the e/gamma and tau instances of ery_sort behind flat ports
# (syn/top), since the interface ports of ery_sort take the jet widths when the module is the
# top. ery_win_sum_cone is the cone instance of ery_win_sum, likewise.
PNR_TOPS := ery_seed ery_sort ery_egamma ery_tau ery_tower_cal ery_win_sum ery_win_sum_cone \
	ery_readout ery_link_rx ery_sort_eg ery_sort_tau ery_sums ery_pileup ery_olr ery_lrjet \
	ery_lrmerge ery_line_buf ery_anomaly
PNR_WRAPPERS := ery_sort_eg ery_sort_tau ery_win_sum_cone

# Global stage units, largest first, each read from the file list of the global top
GL_PNR_TOPS := ery_gl_decide ery_gl_sort ery_gl_sums ery_gl_frame ery_gl_regs ery_gl_input
PNR_TOPS += $(GL_PNR_TOPS)

# Preprocessor units, each read from the file list of the preprocessor
# The eight lanes differ only in their index, so lane 0 stands for them all. It is laid out as
# ery_pre_lane_zero (syn/top), which brings out its own results alone, because a lane leaves
# the result elements of the seven others undriven.
PRE_PNR_TOPS := ery_pre_regs ery_pre_lane_zero ery_pre_frame ery_pre_input ery_pre_spy
PNR_WRAPPERS += ery_pre_lane_zero
PNR_TOPS += $(PRE_PNR_TOPS)
PNR_UNITS ?= $(PNR_TOPS)
PNR_KEEP_DATABASES ?=

# Layouts side by side in make pnr, sharing IMPL_CORES
# A layout keeps fewer than two cores busy on average, so three run side by side. That stays
# within 20 GB: the block synthesis of gate-sim peaks at 4.6 GB, and a layout at 1.0 GB for
# 44,000 routed cells and 1.9 GB for 89,000, which puts ery_seed (244,000) near 4 GB.
PNR_JOBS ?= 3
PNR_CORES ?= $(shell echo $$(( $(IMPL_CORES) / $(PNR_JOBS) > 0 ? $(IMPL_CORES) / $(PNR_JOBS) : 1 )))

# File list of one top
top_list = $(strip $(if $(filter $(1),$(PNR_WRAPPERS)),syn/top/$(1).f,\
	$(if $(filter $(1),$(GL_PNR_TOPS)),$(GL_LIST),\
	$(if $(filter $(1),$(PRE_PNR_TOPS)),$(PRE_LIST),rtl/$(1).f))))

.PHONY: synth synth-l1calo synth-global synth-pre pnr gate-sim gate-sim-global gate-sim-pre \
	$(addprefix pnr-,$(PNR_TOPS))

# Synthesize one top: name, file list, folder
define synth_one
	@mkdir -p $(3)
	@echo "synth: $(1) into $(3)"
	@$(SYNTH_CMD) > $(3)/synth.log 2>&1 || { tail -20 $(3)/synth.log; exit 1; }
	$(PYTHON) tools/synth_summary.py $(3)/synth.log | tee $(3)/summary.txt; exit $${PIPESTATUS[0]}
endef

# Synthesize the three tops at the slow corner
synth: synth-l1calo synth-global synth-pre

synth-l1calo: TOP = ery_l1calo
synth-l1calo: TOP_LIST = rtl/ery_l1calo.f
synth-l1calo: SYNTH_DIR = $(IMPL)/ery_l1calo/synth
synth-l1calo:
	$(call synth_one,$(TOP),$(TOP_LIST),$(SYNTH_DIR))
	$(PYTHON) syn/unit_registers.py --netlist $(SYNTH_DIR)/ery_l1calo.v --top ery_l1calo \
	  --synth-summary $(SYNTH_DIR)/summary.txt --lib $(SYNTH_LIBS)

synth-global: TOP = $(GL_TOP)
synth-global: TOP_LIST = $(GL_LIST)
synth-global: SYNTH_DIR = $(IMPL)/$(GL_TOP)/synth
synth-global:
	$(call synth_one,$(TOP),$(TOP_LIST),$(SYNTH_DIR))
	$(PYTHON) syn/unit_registers.py --netlist $(SYNTH_DIR)/$(GL_TOP).v --top $(GL_TOP) \
	  --synth-summary $(SYNTH_DIR)/summary.txt --lib $(SYNTH_LIBS)

synth-pre: TOP = $(PRE_TOP)
synth-pre: TOP_LIST = $(PRE_LIST)
synth-pre: SYNTH_DIR = $(IMPL)/$(PRE_TOP)/synth
synth-pre:
	$(call synth_one,$(TOP),$(TOP_LIST),$(SYNTH_DIR))
	$(PYTHON) syn/unit_registers.py --netlist $(SYNTH_DIR)/$(PRE_TOP).v --top $(PRE_TOP) \
	  --synth-summary $(SYNTH_DIR)/summary.txt --lib $(SYNTH_LIBS)

# Synthesize one preprocessor unit from its own file list, such as synth-pre-ery_pre_frame
synth-pre-%: TOP = $*
synth-pre-%: TOP_LIST = rtl/$*.f
synth-pre-%: SYNTH_DIR = $(IMPL)/$*/synth
synth-pre-%:
	$(call synth_one,$*,$(TOP_LIST),$(SYNTH_DIR))

# Lay out, check and prove every top, simulate the three netlists, then summarize
# The summary is a line of its own, so that make -n only prints it.
pnr:
	@echo "pnr: $(words $(PNR_UNITS)) tops and the netlist tests, $(PNR_JOBS) at a time on $(PNR_CORES) cores each"
	@mkdir -p $(IMPL); start=$$(date +%s); \
	$(MAKE) --no-print-directory --output-sync=target -k -j$(PNR_JOBS) IMPL_CORES=$(PNR_CORES) \
	  gate-sim gate-sim-global gate-sim-pre $(addprefix pnr-,$(PNR_UNITS)); \
	echo $$? > $(IMPL)/pnr_make_status; \
	echo "pnr: layouts and netlist tests done after $$(( $$(date +%s) - start )) s"
	$(PYTHON) syn/pnr_summary.py --impl $(IMPL) --out $(IMPL)/pnr_summary.txt $(PNR_UNITS); \
	status=$$?; \
	echo "pnr: $(IMPL) holds $$(du -sm $(IMPL) | cut -f1) MB"; \
	test $$status = 0 && test "$$(cat $(IMPL)/pnr_make_status)" = 0

# The stage databases of a top are removed once its checks and proof have passed, to keep make
# pnr within one disk. A top that fails stops before that and keeps them for debugging, and
# PNR_KEEP_DATABASES=1 keeps them for every top.
# The layout step clears MAKEFLAGS, because the stock flow's make would otherwise join the
# job server of make pnr and run its stages in parallel, and a stage then misses the
# constraint file of the one before it.
$(addprefix pnr-,$(PNR_TOPS)): TOP = $*
$(addprefix pnr-,$(PNR_TOPS)): TOP_LIST = $(call top_list,$*)
$(addprefix pnr-,$(PNR_TOPS)): SYNTH_DIR = $(IMPL)/$*/synth
$(addprefix pnr-,$(PNR_TOPS)): pnr-%:
	@rm -rf $(IMPL)/$*
	$(call synth_one,$*,$(TOP_LIST),$(IMPL)/$*/synth)
	MAKEFLAGS= MFLAGS= $(PNR_CMD) $* $(IMPL)/$*/synth/$*.v $(IMPL)/$*/flow $(IMPL_CORES) \
	  | tee $(IMPL)/$*/pnr.log; exit $${PIPESTATUS[0]}
	$(PYTHON) syn/pnr_check.py --top $* --flow $(IMPL)/$*/flow
	$(EQ_CMD) $* $(TOP_LIST) $(IMPL)/$*/flow/results/asap7/$*/base/6_final.v \
	  $(IMPL)/$*/synth/stages $(IMPL)/$*/eq $(EQ_BUDGET_S) $(SYNTH_LIBS)
	@echo equivalent > $(IMPL)/$*/eq/verdict
	$(if $(filter 1,$(PNR_KEEP_DATABASES)),@echo "pnr: $* keeps its databases",$(PYTHON) syn/pnr_clean.py --top $* --folder $(IMPL)/$*)

gate-sim: synth-l1calo
	@rm -rf $(IMPL)/gate_sim
	$(GATE_SIM_CMD) $(IMPL)/ery_l1calo/synth/ery_l1calo.v $(IMPL)/gate_sim reset_x
	$(PYTHON) dv/model/gen_vectors.py --case dv/tests/cases/$(GATE_CASE).json \
	  --out $(BUILD)/vectors/$(GATE_CASE)
	$(GATE_SIM_CMD) $(IMPL)/ery_l1calo/synth/ery_l1calo.v $(IMPL)/gate_sim top \
	  $(BUILD)/vectors/$(GATE_CASE)
	@echo passed > $(IMPL)/gate_sim/verdict

gate-sim-global: synth-global
	@rm -rf $(IMPL)/gate_sim_global
	$(GATE_SIM_CMD) $(IMPL)/$(GL_TOP)/synth/$(GL_TOP).v $(IMPL)/gate_sim_global gl_reset_x
	$(PYTHON) dv/model/gen_vectors.py --case dv/tests/cases/$(GL_GATE_CASE).json \
	  --out $(BUILD)/vectors/$(GL_GATE_CASE)
	$(GATE_SIM_CMD) $(IMPL)/$(GL_TOP)/synth/$(GL_TOP).v $(IMPL)/gate_sim_global gl_top \
	  $(BUILD)/vectors/$(GL_GATE_CASE)
	@echo passed > $(IMPL)/gate_sim_global/verdict

gate-sim-pre: synth-pre
	@rm -rf $(IMPL)/gate_sim_pre
	$(GATE_SIM_CMD) $(IMPL)/$(PRE_TOP)/synth/$(PRE_TOP).v $(IMPL)/gate_sim_pre pre_reset_x
	$(PYTHON) dv/model/gen_vectors.py --case dv/tests/cases/$(PRE_GATE_CASE).json \
	  --out $(BUILD)/vectors/$(PRE_GATE_CASE)
	$(GATE_SIM_CMD) $(IMPL)/$(PRE_TOP)/synth/$(PRE_TOP).v $(IMPL)/gate_sim_pre pre_top \
	  $(BUILD)/vectors/$(PRE_GATE_CASE)
	@echo passed > $(IMPL)/gate_sim_pre/verdict
