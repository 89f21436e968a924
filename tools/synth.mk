# ============================================================================
# synth.mk : synthesis of the units and of the whole design
# ============================================================================

SYNTH_DIR   := build/synth
SYNTH_SDC   := syn/constraints.sdc
SYNTH_LIST  := rtl/mtsu.f
SYNTH_UNITS := mtsu_lane_rx mtsu_marker_lock mtsu_deskew mtsu_fec_dec mtsu_pcs_decode \
               mtsu_lane_tracker mtsu_stamp mtsu_tod mtsu_frame_out mtsu_frame_fcs mtsu_regs \
               mtsu_ref_capture mtsu_servo mtsu_rate_hist

.PHONY: synth synth-units synth-reduced

# reduced build for layout: one port, shallowest deskew
SYNTH_REDUCED := PORTS=1,DEPTH=16

# default build through the scalar-parameter wrapper
synth:
	SYNTH_EFFORT=high bash tools/synth.sh $(SYNTH_DIR)/full $(SYNTH_SDC) $(SYNTH_LIST) \
	  mtsu_build:syn/mtsu_build.sv

synth-reduced:
	SYNTH_PARAMS=$(SYNTH_REDUCED) bash tools/synth.sh $(SYNTH_DIR)/reduced \
	  $(SYNTH_SDC) $(SYNTH_LIST) mtsu_build:syn/mtsu_build.sv

# each unit alone at its default configuration
synth-units:
	bash tools/synth.sh $(SYNTH_DIR)/units $(SYNTH_SDC) $(SYNTH_LIST) $(SYNTH_UNITS)
