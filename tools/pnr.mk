# Layout of the trial block, outside CI: gatesyn's netlist through the stock
# ORFS flow on ASAP7, with every stage run by laypnr.
PNR_DIR     ?= $(BUILD)/pnr
PNR_STAGE   ?= finish
PNR_THREADS ?= 4
PNR_STEPS   ?= synth layout report eqcheck gatesim

.PHONY: pnr

pnr:
	@bash tools/pnr.sh --out $(PNR_DIR) --stage $(PNR_STAGE) --threads $(PNR_THREADS) --steps "$(PNR_STEPS)"
