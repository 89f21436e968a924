# ============================================================================
# mtsu_axil_slave.sby : AXI4-Lite responses, order, reset and progress
# ============================================================================

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang -D FORMAL mtsu_pkg.sv mtsu_fifo.sv mtsu_axil_slave.sv mtsu_axil_slave_props.sv --top mtsu_axil_slave_props
prep -top mtsu_axil_slave_props

[files]
../../rtl/mtsu_pkg.sv
../../rtl/mtsu_fifo.sv
../../rtl/mtsu_axil_slave.sv
mtsu_axil_slave_props.sv
