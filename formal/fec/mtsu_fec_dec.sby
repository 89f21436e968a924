# ============================================================================
# mtsu_fec_dec.sby : RS-FEC decoder order, tags, clear and room
# ============================================================================

[tasks]
timing
write cut
order cut

[options]
mode bmc
timing: depth 90
write: depth 42
order: depth 52
timeout 600

[engines]
abc bmc3

[script]
timing: read_slang -D FORMAL -D SYNTHESIS --unroll-limit 1000000 --blackboxed-module fakeregfile_64x64 mtsu_pkg.sv mtsu_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv mtsu_ram_tile.sv mtsu_ram_1r1w.sv mtsu_fifo.sv mtsu_fec_regroup.sv mtsu_fec_syndrome.sv mtsu_fec_keyeq.sv mtsu_fec_inverse.sv mtsu_fec_search.sv mtsu_fec_cut.sv mtsu_fec_buffer.sv mtsu_fec_dec.sv mtsu_fec_dec_order.sv mtsu_fec_dec_props.sv --top mtsu_fec_dec_props
write: read_slang -D FORMAL -D SYNTHESIS --unroll-limit 1000000 --blackboxed-module fakeregfile_64x64 -G CUT=1 --blackboxed-module mtsu_fec_syndrome --blackboxed-module mtsu_fec_keyeq --blackboxed-module mtsu_fec_search mtsu_pkg.sv mtsu_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv mtsu_ram_tile.sv mtsu_ram_1r1w.sv mtsu_fifo.sv mtsu_fec_regroup.sv mtsu_fec_syndrome.sv mtsu_fec_keyeq.sv mtsu_fec_inverse.sv mtsu_fec_search.sv mtsu_fec_cut.sv mtsu_fec_buffer.sv mtsu_fec_dec.sv mtsu_fec_dec_order.sv mtsu_fec_dec_props.sv --top mtsu_fec_dec_props
order: read_slang -D FORMAL -D SYNTHESIS --unroll-limit 1000000 --blackboxed-module fakeregfile_64x64 -G CUT=1 -G MID_RESET=0 --blackboxed-module mtsu_fec_syndrome --blackboxed-module mtsu_fec_keyeq --blackboxed-module mtsu_fec_search mtsu_pkg.sv mtsu_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv mtsu_ram_tile.sv mtsu_ram_1r1w.sv mtsu_fifo.sv mtsu_fec_regroup.sv mtsu_fec_syndrome.sv mtsu_fec_keyeq.sv mtsu_fec_inverse.sv mtsu_fec_search.sv mtsu_fec_cut.sv mtsu_fec_buffer.sv mtsu_fec_dec.sv mtsu_fec_dec_order.sv mtsu_fec_dec_props.sv --top mtsu_fec_dec_props
prep -top mtsu_fec_dec_props

# The row ring's data and parity feed no property, so its macros are cut,
# and so are the units named above.
cutpoint -blackbox
flatten
memory_map -formal
setundef -undriven -anyseq
opt_clean

# Each task keeps its own properties and takes the buffer's room, which the
# timing task proves, as given.
timing: chformal -remove c:u_out.* c:u_write.* c:f_store_count c:f_store_order
write: chformal -remove c:u_out.* c:f_lag c:f_verdict c:f_store_count c:f_store_order
write: chformal -assert2assume c:f_ring_room c:f_record_room
order: chformal -remove c:u_write.* c:f_lag c:f_verdict
order: chformal -assert2assume c:f_ring_room c:f_record_room c:f_store_room c:f_check_room

[files]
../../rtl/mtsu_pkg.sv
mtsu_regfile_model.sv
../../rtl/models/fakeregfile_32x46.sv
../../rtl/models/fakeregfile_64x64.sv
../../rtl/mtsu_ram_tile.sv
../../rtl/mtsu_ram_1r1w.sv
../../rtl/mtsu_fifo.sv
../../rtl/mtsu_fec_regroup.sv
../../rtl/mtsu_fec_syndrome.sv
../../rtl/mtsu_fec_keyeq.sv
../../rtl/mtsu_fec_inverse.sv
../../rtl/mtsu_fec_search.sv
../../rtl/mtsu_fec_cut.sv
../../rtl/mtsu_fec_buffer.sv
../../rtl/mtsu_fec_dec.sv
mtsu_fec_dec_order.sv
mtsu_fec_dec_props.sv
