# k-induction over four steps proves the counters at every depth. The cover task shows a
# counter filled to its far pool size within 16 cycles.
[tasks]
kind
cover

[options]
kind: mode prove
kind: depth 4
cover: mode cover
cover: depth 16
timeout 540

[engines]
kind: smtbmc yices
cover: smtbmc yices

[script]
read_slang --ignore-assertions dcb_pkg.sv dcb_skid.sv dcb_fifo.sv dcb_rr_arb.sv dcb_ram_1p.sv dcb_ram_1r1w.sv dcb_crc.sv dcb_scrambler.sv dcb_err_lost.sv dcb_link_tx_queue.sv dcb_link_tx_data.sv dcb_link_tx_credit.sv dcb_link_tx_pack.sv dcb_link_tx_out.sv dcb_link_tx.sv dcb_link_tx_harness.sv --top dcb_link_tx_harness
read_slang dcb_pkg.sv dcb_link_tx_props.sv --top dcb_link_tx_props
hierarchy -top dcb_link_tx_props
prep -top dcb_link_tx_props

[files]
../rtl/dcb_pkg.sv
../rtl/dcb_skid.sv
../rtl/dcb_fifo.sv
../rtl/dcb_rr_arb.sv
../rtl/dcb_ram_1p.sv
../rtl/dcb_ram_1r1w.sv
../rtl/dcb_crc.sv
../rtl/dcb_scrambler.sv
../rtl/dcb_err_lost.sv
../rtl/dcb_link_tx_queue.sv
../rtl/dcb_link_tx_data.sv
../rtl/dcb_link_tx_credit.sv
../rtl/dcb_link_tx_pack.sv
../rtl/dcb_link_tx_out.sv
../rtl/dcb_link_tx.sv
dcb_link_tx_harness.sv
dcb_link_tx_props.sv
