# ============================================================================
# formal.mk : unit proofs and their simulation run
# ============================================================================

FORMAL_OUT := $(CURDIR)/build/formal

# proofs as folder/file:task, the task left out where a file has none, the
# longest first so that few jobs still finish early
FORMAL_PROOFS := frame/mtsu_frame_out:bmc \
                 fec/mtsu_fec_dec:timing \
                 fec/mtsu_fec_dec:write \
                 frame/mtsu_frame_out:reach \
                 fec/mtsu_fec_dec:order \
                 frame/mtsu_frame_out:drain \
                 axil/mtsu_axil_slave \
                 pcs/mtsu_pcs_decode \
                 fifo/mtsu_fifo:depth3 \
                 fifo/mtsu_fifo:depth4 \
                 cdc/mtsu_cdc_fifo

# the frame output and its RAM models
FRAME_OUT_FILES := rtl/mtsu_pkg.sv,rtl/models/mtsu_regfile_model.sv,$\
                   rtl/models/fakeregfile_32x46.sv,rtl/models/fakeregfile_64x64.sv,$\
                   rtl/mtsu_ram_tile.sv,$\
                   rtl/mtsu_ram_1r1w.sv,rtl/mtsu_fifo.sv,rtl/mtsu_fifo_reg.sv,$\
                   rtl/mtsu_frame_fcs.sv,rtl/mtsu_frame_writer.sv,$\
                   rtl/mtsu_frame_commit.sv,$\
                   rtl/mtsu_frame_reader.sv,rtl/mtsu_frame_out.sv

# the RS-FEC decoder and its RAM models
FEC_DEC_FILES := rtl/mtsu_pkg.sv,rtl/models/mtsu_regfile_model.sv,$\
                 rtl/models/fakeregfile_32x46.sv,rtl/models/fakeregfile_64x64.sv,$\
                 rtl/mtsu_ram_tile.sv,rtl/mtsu_ram_1r1w.sv,rtl/mtsu_fifo.sv,$\
                 rtl/mtsu_fec_regroup.sv,rtl/mtsu_fec_syndrome.sv,rtl/mtsu_fec_keyeq.sv,$\
                 rtl/mtsu_fec_inverse.sv,rtl/mtsu_fec_search.sv,rtl/mtsu_fec_cut.sv,$\
                 rtl/mtsu_fec_buffer.sv,rtl/mtsu_fec_dec.sv

# harness tops and their sources for the simulator
FORMAL_SIMS := mtsu_fifo_props:rtl/mtsu_fifo.sv,formal/fifo/mtsu_fifo_props.sv \
               mtsu_axil_slave_props:rtl/mtsu_pkg.sv,rtl/mtsu_fifo.sv,rtl/mtsu_axil_slave.sv,formal/axil/mtsu_axil_slave_props.sv \
               mtsu_pcs_decode_props:rtl/mtsu_pkg.sv,rtl/mtsu_fifo.sv,rtl/mtsu_descrambler.sv,rtl/mtsu_fec_transcode.sv,rtl/mtsu_pcs_decode.sv,formal/pcs/mtsu_pcs_decode_props.sv \
               mtsu_cdc_fifo_props:rtl/mtsu_sync.sv,rtl/mtsu_cdc_fifo.sv,formal/cdc/mtsu_cdc_fifo_props.sv \
               mtsu_frame_out_props:$(FRAME_OUT_FILES),formal/frame/mtsu_frame_out_props.sv \
               mtsu_fec_dec_props:$(FEC_DEC_FILES),formal/fec/mtsu_fec_dec_order.sv,formal/fec/mtsu_fec_dec_props.sv

.PHONY: formal formal-proofs formal-sims

formal: formal-proofs formal-sims

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------

# Only a PASS counts. A failure, an unknown result, a timeout or a missing
# tool fails the target. The proofs run side by side, one to a core.
FORMAL_JOBS       ?= $(shell nproc)
FORMAL_PROOF_RUNS := $(addprefix formal-proof-,$(shell seq 1 $(words $(FORMAL_PROOFS))))

formal-proofs:
	@mkdir -p $(FORMAL_OUT)
	@rm -f $(FORMAL_OUT)/summary.txt
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_PROOF_RUNS); \
	pass=$$(cat $(FORMAL_OUT)/summary.txt 2>/dev/null | grep -c ' PASS '); \
	echo "formal: $$pass passed, $$(( $(words $(FORMAL_PROOFS)) - pass )) failed"; \
	[ $$pass -eq $(words $(FORMAL_PROOFS)) ]

$(FORMAL_PROOF_RUNS): formal-proof-%:
	@p=$(word $*,$(FORMAL_PROOFS)); \
	file=$${p%%:*}; task=$${p#*:}; [ "$$task" = "$$p" ] && task=; \
	name=$$(basename $$file)$${task:+_$$task}; work=$(FORMAL_OUT)/$$name; \
	start=$$(date +%s); \
	( cd formal/$$(dirname $$file) && \
	  sby -f -d $$work $$(basename $$file).sby $$task ) > $(FORMAL_OUT)/$$name.log 2>&1; \
	rc=$$?; status=$$(cat $$work/status 2>/dev/null | cut -d' ' -f1); \
	result=PASS; \
	[ $$rc -eq 0 ] && [ "$$status" = PASS ] || result="$${status:-ERROR} (rc $$rc)"; \
	printf '%-28s %-16s %4ss\n' $$name "$$result" $$(( $$(date +%s) - start )) \
	  | tee -a $(FORMAL_OUT)/summary.txt; \
	[ "$$result" = PASS ]

.PHONY: $(FORMAL_PROOF_RUNS)

# ----------------------------------------------------------------------------
# Concurrent forms in the simulator
# ----------------------------------------------------------------------------

FORMAL_SIM_RUNS := $(addprefix formal-sim-,$(shell seq 1 $(words $(FORMAL_SIMS))))

formal-sims:
	@mkdir -p $(FORMAL_OUT)/sim
	@rm -f $(FORMAL_OUT)/sim/summary.txt
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_SIM_RUNS); \
	pass=$$(cat $(FORMAL_OUT)/sim/summary.txt 2>/dev/null | grep -c ' PASS$$'); \
	echo "formal-sims: $$pass passed, $$(( $(words $(FORMAL_SIMS)) - pass )) failed"; \
	[ $$pass -eq $(words $(FORMAL_SIMS)) ]

# Each harness runs in its own folder, so the simulator's scratch files of
# two runs never meet.
$(FORMAL_SIM_RUNS): formal-sim-%:
	@s=$(word $*,$(FORMAL_SIMS)); \
	top=$${s%%:*}; files=$$(echo $${s#*:} | tr ',' ' '); \
	log=$(FORMAL_OUT)/sim/$$top.log; \
	mkdir -p $(FORMAL_OUT)/sim/$$top; \
	( cd $(FORMAL_OUT)/sim/$$top && \
	  $(SIM_CMD) $$(for f in $$files; do echo $(CURDIR)/$$f; done) --top $$top --seed 1 ) \
	  > $$log 2>&1; \
	rc=$$?; result=PASS; \
	[ $$rc -eq 0 ] && grep -q "^$$top: " $$log && ! grep -q "ERROR" $$log || \
	  result="FAIL (rc $$rc)"; \
	printf '%-28s %s\n' $$top "$$result" | tee -a $(FORMAL_OUT)/sim/summary.txt; \
	[ "$$result" = PASS ]

.PHONY: $(FORMAL_SIM_RUNS)
