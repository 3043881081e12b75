[options]
mode bmc
depth 10

[engines]
smtbmc yices

[script]
read_slang --top fv_host_wbuf qs_pkg.sv qs_host_pkg.sv qs_ram_1r1w.sv qs_fifo.sv qs_host_wbuf.sv fv_host_wbuf.sv
prep -top fv_host_wbuf

[files]
rtl/pkg/qs_pkg.sv
rtl/host/qs_host_pkg.sv
rtl/common/qs_ram_1r1w.sv
rtl/common/qs_fifo.sv
rtl/host/qs_host_wbuf.sv
dv/formal/fv_host_wbuf.sv
