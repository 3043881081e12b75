[options]
mode bmc
depth 10

[engines]
smtbmc yices

[script]
read_slang --top fv_read_return qs_pkg.sv qs_ram_1r1w.sv qs_fifo.sv qs_rr_arb.sv qs_read_return.sv fv_read_return.sv
prep -top fv_read_return

[files]
rtl/pkg/qs_pkg.sv
rtl/common/qs_ram_1r1w.sv
rtl/common/qs_fifo.sv
rtl/common/qs_rr_arb.sv
rtl/ret/qs_read_return.sv
dv/formal/fv_read_return.sv
