# ============================================================================
# tools.mk : commands of the simulator and synthesis tools
# ============================================================================

# event-driven four-state simulator
SIM_CMD  := poppy sim

# The register-file macros are library cells, so their simulation models
# only declare them here, unjudged, and the cells stay black boxes.
MACRO_CELLS  := fakeregfile_32x46 fakeregfile_64x64
MACRO_MODELS := $(shell cat rtl/models/mtsu_models.f)

# synthesis elaboration check of the default build
ELAB_CMD := gatesyn lint --top mtsu_build --rules chip --no-latches \
            $(addprefix --blackbox ,$(MACRO_CELLS)) \
            $(addprefix --ours ,$(MACRO_MODELS)) -f rtl/mtsu.f syn/mtsu_build.sv

# synthesis and its timing reports
include tools/synth.mk

# gate-level runs of the synthesized netlist
include tools/gls.mk

# layout and equivalence check, outside CI
include tools/pnr.mk
