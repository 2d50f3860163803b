BUILD ?= build
TOP   ?= ia_llc_top
RTL_F ?= rtl/ia_llc.f
MACROS_F ?= rtl/macros/macros.f

PARAMS_full    ?= SetsPerSlice=2048 PaWidth=40
PARAMS_reduced ?= SetsPerSlice=256 PaWidth=37

SYNTH_DIR     ?= $(BUILD)/synth
SYNTH_SIZE    ?= full
SYNTH_SDC     ?= syn/ia_llc.sdc
SYNTH_EFFORT  ?= medium
SYNTH_THREADS ?= $(shell nproc)
# Setup margin in ps that every clock loses, to see how far the paths reach
SYNTH_SETUP_MARGIN ?= 0
# Units kept as their own level, so their flops are counted apart.
SYNTH_KEEP    ?= ia_fe ia_slice ia_host_port ia_cfg
# Extra kept modules for synth-unit, for a breakdown inside the unit.
UNIT_KEEP     ?=
UNIT_SIZE     ?= reduced

SYNTH_COMMON = --rtl-list $(RTL_F) --macro-list $(MACROS_F) --sdc $(SYNTH_SDC) \
               --effort $(SYNTH_EFFORT) --threads $(SYNTH_THREADS) --setup-margin $(SYNTH_SETUP_MARGIN)

.PHONY: synth synth-unit

synth:
	@bash tools/synth.sh --top $(TOP) --out $(SYNTH_DIR)/$(TOP)-$(SYNTH_SIZE) $(SYNTH_COMMON) \
	  $(foreach p,$(PARAMS_$(SYNTH_SIZE)),--param $(p)) $(foreach m,$(SYNTH_KEEP),--keep $(m))

# A unit is synthesized alone, at the reduced size unless UNIT_SIZE says
# otherwise. Size parameters go only to units that declare them.
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: give UNIT=<module>"; exit 1; }
	@bash tools/synth.sh --unit --top $(UNIT) --out $(SYNTH_DIR)/$(UNIT)-$(UNIT_SIZE) $(SYNTH_COMMON) \
	  $(foreach p,$(PARAMS_$(UNIT_SIZE)),--param $(p)) $(foreach m,$(UNIT_KEEP),--keep $(m))

# One top-level test on the reduced build's netlist, with the kit's cell
# models. Run make synth SYNTH_SIZE=reduced first.
GATE_TEST ?= smoke
GATE_SEED ?= 1
GATE_JOBS ?= 2

.PHONY: synth-gate-test

synth-gate-test:
	@bash tools/gate_top.sh --netlist $(SYNTH_DIR)/$(TOP)-reduced/netlist.v --out $(BUILD)/gate_top \
	  --test $(GATE_TEST) --seed $(GATE_SEED) --jobs $(GATE_JOBS) \
	  --sets $(word 2,$(subst =, ,$(filter SetsPerSlice=%,$(PARAMS_reduced)))) \
	  --pa $(word 2,$(subst =, ,$(filter PaWidth=%,$(PARAMS_reduced))))
