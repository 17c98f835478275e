# Synthesis and layout targets

IMPL ?= $(BUILD)/impl
IMPL_CORES ?= $(JOBS)
SDC ?= syn/ery_l1calo.sdc
GATE_CASE ?= basic_n3
EQ_BUDGET_S ?= 3600

ASAP7_LIB = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS = $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS = $(ASAP7_LIB)/fakeram7_64x256.lib \
	$(ASAP7_LIB)/fakeram7_256x256.lib \
	$(ASAP7_LIB)/fakeregfile_64x64.lib
SYNTH_LIBS = $(SLOW_LIBS) $(MACRO_LIBS)

# Units in order of size, each laid out as its own top
PNR_UNITS ?= ery_line_buf ery_olr ery_pileup ery_sums ery_link_rx ery_win_sum ery_tower_cal \
	ery_egamma ery_readout ery_sort ery_seed

.PHONY: synth pnr gate-sim $(addprefix pnr-,$(PNR_UNITS))

# Synthesize one top: name, file list, folder
define synth_one
	@mkdir -p $(3)
	@echo "synth: $(1) into $(3)"
	@$(SYNTH_CMD) > $(3)/synth.log 2>&1 || { tail -20 $(3)/synth.log; exit 1; }
	$(PYTHON) tools/synth_summary.py $(3)/synth.log | tee $(3)/summary.txt; exit $${PIPESTATUS[0]}
endef

# Synthesize the whole block at the slow corner
synth: TOP = ery_l1calo
synth: TOP_LIST = rtl/ery_l1calo.f
synth: SYNTH_DIR = $(IMPL)/ery_l1calo/synth
synth:
	$(call synth_one,$(TOP),$(TOP_LIST),$(SYNTH_DIR))
	$(PYTHON) syn/unit_registers.py --netlist $(SYNTH_DIR)/ery_l1calo.v --top ery_l1calo \
	  --synth-summary $(SYNTH_DIR)/summary.txt --lib $(SYNTH_LIBS)

# Lay out, check and prove every unit, then simulate the block netlist
pnr: $(addprefix pnr-,$(PNR_UNITS)) gate-sim

$(addprefix pnr-,$(PNR_UNITS)): TOP = $*
$(addprefix pnr-,$(PNR_UNITS)): TOP_LIST = rtl/$*.f
$(addprefix pnr-,$(PNR_UNITS)): SYNTH_DIR = $(IMPL)/$*/synth
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	$(call synth_one,$*,rtl/$*.f,$(IMPL)/$*/synth)
	$(PNR_CMD) $* $(IMPL)/$*/synth/$*.v $(IMPL)/$*/flow $(IMPL_CORES)
	$(PYTHON) syn/pnr_check.py --top $* --flow $(IMPL)/$*/flow
	$(EQ_CMD) $* rtl/$*.f $(IMPL)/$*/flow/results/asap7/$*/base/6_final.v \
	  $(IMPL)/$*/synth/stages $(IMPL)/$*/eq $(EQ_BUDGET_S) $(SYNTH_LIBS)

gate-sim: synth
	$(GATE_SIM_CMD) $(IMPL)/ery_l1calo/synth/ery_l1calo.v $(IMPL)/gate_sim reset_x
	$(PYTHON) dv/model/gen_vectors.py --case dv/tests/cases/$(GATE_CASE).json \
	  --out $(BUILD)/vectors/$(GATE_CASE)
	$(GATE_SIM_CMD) $(IMPL)/ery_l1calo/synth/ery_l1calo.v $(IMPL)/gate_sim top \
	  $(BUILD)/vectors/$(GATE_CASE)
