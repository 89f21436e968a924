# ============================================================================
# mtsu_cdc_fifo.sby : dual-clock FIFO order and loss with free clocks
# ============================================================================

[options]
mode prove
timeout 120
depth 16
multiclock on

# k-induction of depth 16, closed by the pointer invariants of the harness
[engines]
smtbmc yices

[script]
read_slang -D FORMAL mtsu_sync.sv mtsu_cdc_fifo.sv mtsu_cdc_fifo_props.sv --top mtsu_cdc_fifo_props
prep -top mtsu_cdc_fifo_props

[files]
../../rtl/mtsu_sync.sv
../../rtl/mtsu_cdc_fifo.sv
mtsu_cdc_fifo_props.sv
