# ============================================================================
# pnr.mk : layout and equivalence check of the synthesized netlists
# ============================================================================

PNR_DIR    := build/pnr
PNR_CONFIG := syn/layout/config.mk
PNR_CORES  ?= 4
PNR_TOP    := mtsu_build
# The marker round timer sits in the port outside every unit, so it is
# laid out and checked alone as well. The RS-FEC decoder is past 40,000
# cells, so its parts are laid out in its place.
FEC_DEC_PARTS := mtsu_fec_regroup mtsu_fec_syndrome mtsu_fec_keyeq mtsu_fec_search \
                 mtsu_fec_buffer
PNR_UNITS  ?= $(filter-out mtsu_fec_dec,$(SYNTH_UNITS)) mtsu_marker_round $(FEC_DEC_PARTS)

LEC_DIR    := build/lec

# The whole default build is synthesized and timed only. Its layouts of
# record are the reduced build and each unit alone.
PNR_REDUCED_JOB := $(PNR_TOP):reduced:$(SYNTH_REDUCED)
PNR_UNIT_JOBS   := $(foreach u,$(PNR_UNITS),$(u):$(u))

.PHONY: pnr pnr-layout pnr-report lec pnr-reduced

pnr: synth
	$(MAKE) --no-print-directory synth-reduced
	$(MAKE) --no-print-directory synth-units SYNTH_UNITS="$(PNR_UNITS)"
	$(MAKE) --no-print-directory pnr-layout
	$(MAKE) --no-print-directory pnr-report
	$(MAKE) --no-print-directory lec

pnr-layout:
	@set -e; status=0; \
	PNR_CORES=$(PNR_CORES) bash tools/pnr.sh $(PNR_DIR) reduced $(PNR_TOP) \
	  $(SYNTH_DIR)/reduced/$(PNR_TOP)/$(PNR_TOP).v $(PNR_CONFIG) || status=1; \
	for unit in $(PNR_UNITS); do \
	  PNR_CORES=$(PNR_CORES) bash tools/pnr.sh $(PNR_DIR) $$unit $$unit \
	    $(SYNTH_DIR)/units/$$unit/$$unit.v $(PNR_CONFIG) || status=1; \
	done; \
	exit $$status

pnr-report:
	python3 syn/layout/signoff_table.py $(PNR_DIR) $(PNR_TOP):reduced $(PNR_UNIT_JOBS)

# each routed netlist against its source
lec:
	bash tools/lec.sh $(LEC_DIR) $(PNR_DIR) $(SYNTH_DIR) $(PNR_REDUCED_JOB) $(PNR_UNIT_JOBS)

pnr-reduced:
	PNR_CORES=$(PNR_CORES) bash tools/pnr.sh $(PNR_DIR) reduced $(PNR_TOP) \
	  $(SYNTH_DIR)/reduced/$(PNR_TOP)/$(PNR_TOP).v $(PNR_CONFIG)
	python3 syn/layout/signoff_table.py $(PNR_DIR) $(PNR_TOP):reduced
	bash tools/lec.sh $(LEC_DIR) $(PNR_DIR) $(SYNTH_DIR) $(PNR_REDUCED_JOB)
