# ============================================================================
# mtsu_frame_out.sby : frame output stamps, order, drops and start bound
# ============================================================================

[tasks]
bmc free
drain window
reach window
prove free
induct free

[options]
bmc: mode bmc
bmc: depth 23
drain: mode bmc
drain: depth 24
reach: mode cover
reach: depth 24
prove: mode prove
induct: mode prove
induct: depth 6
timeout 480
vcd_sim on

[engines]
bmc: abc bmc3
drain: abc bmc3
reach: smtbmc boolector
prove: abc pdr
induct: smtbmc yices

[script]
free: read_slang -D FORMAL -D SYNTHESIS -G FRAME_WORDS=6 -G DESC_DEPTH=2 -G LEN_MAX=96 -G START_BOUND=5 -G STAMP_LAG=64 mtsu_pkg.sv mtsu_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv mtsu_ram_tile.sv mtsu_ram_1r1w.sv mtsu_fifo.sv mtsu_fifo_reg.sv mtsu_frame_fcs.sv mtsu_frame_writer.sv mtsu_frame_commit.sv mtsu_frame_reader.sv mtsu_frame_out.sv mtsu_frame_out_props.sv --top mtsu_frame_out_props
window: read_slang -D FORMAL -D SYNTHESIS -G FRAME_WORDS=6 -G DESC_DEPTH=2 -G LEN_MAX=96 -G START_BOUND=5 -G STAMP_LAG=64 -G WORD_CYCLES=8 mtsu_pkg.sv mtsu_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv mtsu_ram_tile.sv mtsu_ram_1r1w.sv mtsu_fifo.sv mtsu_fifo_reg.sv mtsu_frame_fcs.sv mtsu_frame_writer.sv mtsu_frame_commit.sv mtsu_frame_reader.sv mtsu_frame_out.sv mtsu_frame_out_props.sv --top mtsu_frame_out_props
prep -top mtsu_frame_out_props

# The check result is a free input, so the CRC of the beats leaves the cone.
flatten
cutpoint w:u_dut.u_fcs.done_fail

# Memories become flops before the witness names are given, so that a failed
# run can write its trace.
memory_map -formal

[files]
../../rtl/mtsu_pkg.sv
../../rtl/models/mtsu_regfile_model.sv
../../rtl/models/fakeregfile_32x46.sv
../../rtl/models/fakeregfile_64x64.sv
../../rtl/mtsu_ram_tile.sv
../../rtl/mtsu_ram_1r1w.sv
../../rtl/mtsu_fifo.sv
../../rtl/mtsu_fifo_reg.sv
../../rtl/mtsu_frame_fcs.sv
../../rtl/mtsu_frame_writer.sv
../../rtl/mtsu_frame_commit.sv
../../rtl/mtsu_frame_reader.sv
../../rtl/mtsu_frame_out.sv
mtsu_frame_out_props.sv
