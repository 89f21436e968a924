# ============================================================================
# mtsu_fifo.sby : FIFO order, loss, duplication and level with flush
# ============================================================================

[tasks]
depth3
depth4

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
depth3: read_slang -D FORMAL -G DEPTH=3 mtsu_fifo.sv mtsu_fifo_props.sv --top mtsu_fifo_props
depth4: read_slang -D FORMAL -G DEPTH=4 mtsu_fifo.sv mtsu_fifo_props.sv --top mtsu_fifo_props
prep -top mtsu_fifo_props

[files]
../../rtl/mtsu_fifo.sv
mtsu_fifo_props.sv
