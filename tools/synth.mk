# synthesis and timing at the slow corner

SYNTH_DIR := $(BUILD)/synth
ASAP7_DIR := $(or $(FLOW_HOME),/opt/orfs/flow)/platforms/asap7
ASAP7_LIB := $(ASAP7_DIR)/lib/NLDM

# RVT SS cells of the stock WC corner, macros last since the first library sets the units
SYNTH_LIBS := \
  $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/fakeram7_2048x39.lib \
  $(ASAP7_LIB)/fakeregfile_128x64.lib
SYNTH_LEFS := \
  $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
  $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(ASAP7_DIR)/lef/fakeram7_2048x39.lef \
  $(ASAP7_DIR)/lef/fakeregfile_128x64.lef
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_LATCH_CELLS := DHL* DLL*

# the synthesizer's default memory limit
SYNTH_MEMORY_BITS := 4096

# settings that every synthesis run shares
synth_env = SYNTH_FILES=$(RTL_F) SYNTH_BLACKBOXES=syn/macros_blackbox.v \
  SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_LEFS="$(SYNTH_LEFS)" \
  SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_LATCH_CELLS="$(SYNTH_LATCH_CELLS)" \
  SYNTH_MEMORY_BITS=$(SYNTH_MEMORY_BITS)

# arguments: output folder, parameters, top (acb_top if empty), folder for the stages,
# anything in the fifth to leave out the slack check of a netlist kept for simulation only,
# and the constraints (the top's if empty)
synth_run = mkdir -p $(1) && \
  SYNTH_TOP=$(or $(3),acb_top) SYNTH_OUT=$(1) SYNTH_STAGES=$(4) SYNTH_SDC=$(or $(6),syn/acb_top.sdc) \
  SYNTH_PARAMS="$(2)" SYNTH_THREADS=$(JOBS) $(synth_env) \
  gatesyn tools/synth.tcl 2>&1 | tee $(1)/synth.log; test $${PIPESTATUS[0]} -eq 0 $(if $(5),,&& \
  { grep -q 'FLOW-040.* is met ' $(1)/synth.log || { echo "synth: negative setup slack by the layout estimate" >&2; false; }; })

.PHONY: synth-small

# Units of the top and of a slice are synthesized alone at the parameters of their first
# instance, two at a time, and their netlists are joined under the top and timed as one. Parts
# (parent.module) are timed alone too but reach the joined netlist inside their parent.
# Every slice takes the netlists of slice 0, whose transaction ids carry slice 0 in their
# constant slice field, so the joined netlist serves timing only.
SYNTH_UNITS := acb_regs acb_cnt acb_odp acb_icb_home acb_fup acb_fpk \
  acb_ht_lb acb_seq acb_sf acb_ht acb_snp acb_rt
SYNTH_PARTS := acb_odp.acb_icb acb_ht_lb.acb_lb_front acb_rt.acb_lb_front
SYNTH_UNIT_JOBS ?= 2

# address space of each step, in bytes
SYNTH_STEP_MEMORY ?= 7000000000

synth:
	rm -rf $(SYNTH_DIR)/top $(SYNTH_DIR)/units $(SYNTH_DIR)/whole
	$(synth_env) python3 tools/synth_units.py --out $(SYNTH_DIR) \
	  --units $(SYNTH_UNITS) --parts $(SYNTH_PARTS) --jobs $(SYNTH_UNIT_JOBS) \
	  --memory $(SYNTH_STEP_MEMORY) --unit-sdc syn/unit.sdc --top-sdc syn/acb_top.sdc \
	  --revision "$$(git rev-parse --short HEAD)$$(git diff --quiet HEAD -- rtl syn tools || echo ' with local changes')"

synth-small:
	$(call synth_run,$(SYNTH_DIR)/small,HT_DEPTH=64 RT_DEPTH=64 SF_ENTRIES=1024 SF_WAYS=4)
